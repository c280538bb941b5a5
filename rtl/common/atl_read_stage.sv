// Two-entry output stage behind a RAM that answers a read one cycle later.
// The owner issues a read only while rd_room is high, so the word in flight
// always has an entry to land in, and the head is entry 0.
module atl_read_stage #(
    parameter int unsigned WIDTH = 9
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             rd_en,
    output logic             rd_room,
    input  logic [WIDTH-1:0] rd_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [      1:0] held
);

  logic             rd_pending;
  logic [      1:0] stage_valid;
  logic [WIDTH-1:0] stage_data  [2];
  logic [      1:0] stage_count;
  logic             pop;

  assign stage_count = {1'b0, stage_valid[0]} + {1'b0, stage_valid[1]};
  assign out_valid   = stage_valid[0];
  assign out_data    = stage_data[0];
  assign pop         = out_valid & out_ready;
  assign held        = stage_count + 2'(rd_pending);
  assign rd_room     = (stage_count + 2'(rd_pending) - 2'(pop)) < 2'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_pending <= 1'b0;
    end else if (rd_en | rd_pending) begin
      rd_pending <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (rd_pending | pop) begin
      unique case ({
        rd_pending, pop
      })
        2'b10: begin
          if (stage_valid[0]) begin
            stage_valid[1] <= 1'b1;
          end else begin
            stage_valid[0] <= 1'b1;
          end
        end
        2'b01: begin
          stage_valid[0] <= stage_valid[1];
          stage_valid[1] <= 1'b0;
        end
        default: begin
          stage_valid[0] <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case ({
      rd_pending, pop
    })
      2'b10: begin
        if (stage_valid[0]) begin
          stage_data[1] <= rd_data;
        end else begin
          stage_data[0] <= rd_data;
        end
      end
      2'b01: begin
        stage_data[0] <= stage_data[1];
      end
      2'b11: begin
        if (stage_valid[1]) begin
          stage_data[0] <= stage_data[1];
          stage_data[1] <= rd_data;
        end else begin
          stage_data[0] <= rd_data;
        end
      end
      default: begin
      end
    endcase
  end

endmodule

// FIFO on a 1R1W RAM with a two-entry output stage, valid/ready on both sides,
// full throughput. Reads are issued one cycle ahead into the output stage, so the
// RAM sits still while the FIFO is empty or its output stage is full.
module atl_fifo_ram #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 9,
    localparam int unsigned CNT_W = $clog2(DEPTH + 3),
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [CNT_W-1:0] count
);

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [CNT_W-1:0] ram_count;
  logic             push;
  logic             ram_rd;
  logic             rd_pending;
  logic [WIDTH-1:0] ram_rd_data;

  // Output stage: two entries so a read in flight always has room
  logic [1:0]       stage_valid;
  logic [WIDTH-1:0] stage_data[2];
  logic [1:0]       stage_count;
  logic             pop;

  assign stage_count = {1'b0, stage_valid[0]} + {1'b0, stage_valid[1]};
  assign out_valid   = stage_valid[0];
  assign out_data    = stage_data[0];
  assign pop         = out_valid & out_ready;
  assign in_ready    = (ram_count != CNT_W'(DEPTH));
  assign push        = in_valid & in_ready;
  assign count       = ram_count + CNT_W'(stage_count) + CNT_W'(rd_pending);

  // Read ahead when the output stage will have room for it
  assign ram_rd = (ram_count != '0) &&
      ((2'(stage_count) + 2'(rd_pending) - 2'(pop)) < 2'd2);

  atl_ram_1r1w #(
      .WORDS(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_rd),
      .rd_addr(rd_ptr),
      .rd_data(ram_rd_data),
      .wr_en  (push),
      .wr_addr(wr_ptr),
      .wr_data(in_data),
      .wr_mask({WIDTH{1'b1}})
  );

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      ram_count  <= '0;
      rd_pending <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (ram_rd) begin
        rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      if (push != ram_rd) begin
        ram_count <= push ? ram_count + 1'b1 : ram_count - 1'b1;
      end
      rd_pending <= ram_rd;
    end
  end

  // Output stage, entry 0 is the head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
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
        2'b11: begin
          stage_valid[0] <= 1'b1;
          stage_valid[1] <= stage_valid[1];
        end
        default: begin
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
          stage_data[1] <= ram_rd_data;
        end else begin
          stage_data[0] <= ram_rd_data;
        end
      end
      2'b01: begin
        stage_data[0] <= stage_data[1];
      end
      2'b11: begin
        if (stage_valid[1]) begin
          stage_data[0] <= stage_data[1];
          stage_data[1] <= ram_rd_data;
        end else begin
          stage_data[0] <= ram_rd_data;
        end
      end
      default: begin
      end
    endcase
  end

endmodule

// FIFO on a 1R1W RAM with a two-entry output stage, valid/ready on both sides,
// full throughput. Reads are issued one cycle ahead into the output stage, so the
// RAM sits still while the FIFO is empty or its output stage is full.
module atl_fifo_ram #(
    parameter  int unsigned DEPTH = 512,
    parameter  int unsigned WIDTH = 9,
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
  logic             rd_room;
  logic [WIDTH-1:0] ram_rd_data;
  logic [      1:0] stage_held;

  assign in_ready = (ram_count != CNT_W'(DEPTH));
  assign push     = in_valid & in_ready;
  assign ram_rd   = (ram_count != '0) && rd_room;
  assign count    = ram_count + CNT_W'(stage_held);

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
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      ram_count <= '0;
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
    end
  end

  atl_read_stage #(
      .WIDTH(WIDTH)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_en    (ram_rd),
      .rd_room  (rd_room),
      .rd_data  (ram_rd_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .held     (stage_held)
  );

endmodule

// Flat-port wrapper around atl_gated_bank for the unit testbench
module tb_atl_gated_bank #(
    parameter  int unsigned WIDTH       = 16,
    parameter  int unsigned DEPTH       = 8,
    parameter  int unsigned GROUP_SIZE  = 2,
    parameter  bit          RESET       = 1'b0,
    parameter  int unsigned RESET_VALUE = 0,
    localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   we,
    input  logic [     ADDR_W-1:0] waddr,
    input  logic [      WIDTH-1:0] wdata,
    output logic [DEPTH*WIDTH-1:0] q
);

  logic [DEPTH-1:0][WIDTH-1:0] bank_q;

  atl_gated_bank #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .GROUP_SIZE (GROUP_SIZE),
      .RESET      (RESET),
      .RESET_VALUE(WIDTH'(RESET_VALUE))
  ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .q    (bank_q)
  );

  assign q = bank_q;

endmodule

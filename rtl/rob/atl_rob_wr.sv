// B responses from the write walk
module atl_rob_wr #(
    parameter int unsigned TOKEN_W = atl_pkg::TOKEN_W,
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned OUT_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                             take,
    input  logic               [TOKEN_W-1:0] take_token,
    input  logic               [   ID_W-1:0] take_id,
    input  atl_pkg::err_code_e               take_code,
    output logic                             engine_ready,

    output logic                      b_valid,
    output logic [          ID_W-1:0] b_id,
    output logic [               1:0] b_resp,
    output logic [atl_pkg::ERR_W-1:0] b_user,
    input  logic                      b_ready,
    input  logic                      b_hold,

    output logic               done_valid,
    output logic [TOKEN_W-1:0] done_token
);

  logic out_valid;
  logic accept;
  atl_pkg::err_code_e out_code;

  // The take waits on in_ready, the count is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  atl_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(TOKEN_W + ID_W + atl_pkg::ERR_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_ready (engine_ready),
      .in_data  ({take_token, take_id, take_code}),
      .out_valid(out_valid),
      .out_ready(accept),
      .out_data ({done_token, b_id, out_code}),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign b_valid = out_valid & !b_hold;
  assign accept = b_valid & b_ready;
  assign b_resp = atl_pkg::axi_resp_of(out_code);
  assign b_user = out_code;
  assign done_valid = accept;

endmodule

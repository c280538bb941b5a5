// B responses from the write walk
module atl_rob_wr #(
    parameter int unsigned TOKEN_W = atl_pkg::TOKEN_W,
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned OUT_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic port_en,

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
  logic [TOKEN_W-1:0] out_token;
  logic [ID_W-1:0] out_id;
  atl_pkg::err_code_e out_code;
  logic b_offer;
  logic b_load;
  logic b_pop;
  logic accept;
  logic [TOKEN_W-1:0] b_token;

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
      .out_ready(b_pop),
      .out_data ({out_token, out_id, out_code}),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Output register, loaded as in the read engine
  assign b_offer = out_valid & !b_hold;
  assign b_pop   = b_offer & b_load;
  assign accept  = b_valid & b_ready;

  atl_reg_slice #(
      .WIDTH     (TOKEN_W + ID_W + 2 + atl_pkg::ERR_W),
      .SKID      (1'b0),
      .GATE_VALID(1'b1)
  ) u_b_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_en  (port_en),
      .in_valid (b_offer),
      .in_ready (b_load),
      .in_data  ({out_token, out_id, atl_pkg::axi_resp_of(out_code), out_code}),
      .out_valid(b_valid),
      .out_ready(b_ready),
      .out_data ({b_token, b_id, b_resp, b_user})
  );

  assign done_valid = accept;
  assign done_token = b_token;

endmodule

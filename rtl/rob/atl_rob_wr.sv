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
  logic b_valid_q;
  logic b_full_q;
  logic b_full_next;
  logic b_load;
  logic b_pop;
  logic accept;
  logic [TOKEN_W-1:0] b_token_q;
  logic [ID_W-1:0] b_id_q;
  logic [1:0] b_resp_q;
  atl_pkg::err_code_e b_code_q;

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
  assign accept = b_valid_q & b_ready;
  assign b_load = !b_full_q | accept;
  assign b_pop = b_load & out_valid & !b_hold;
  assign b_full_next = b_load ? b_pop : b_full_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_full_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      b_full_q  <= b_full_next;
      b_valid_q <= port_en & b_full_next;
    end
  end

  always_ff @(posedge clk) begin
    if (b_pop) begin
      b_token_q <= out_token;
      b_id_q    <= out_id;
      b_resp_q  <= atl_pkg::axi_resp_of(out_code);
      b_code_q  <= out_code;
    end
  end

  assign b_valid = b_valid_q;
  assign b_id = b_id_q;
  assign b_resp = b_resp_q;
  assign b_user = b_code_q;
  assign done_valid = accept;
  assign done_token = b_token_q;

endmodule

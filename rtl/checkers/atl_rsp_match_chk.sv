// Assertions on the response matcher
module atl_rsp_match_chk #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned TOKEN_W = TAG_W + 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            rx_ready,
    input logic                            ctx_steal,
    input logic                            evt_valid,
    input logic              [  TAG_W-1:0] evt_tag,
    input atl_pkg::verdict_e               verdict,
    input logic                            rob_valid,
    input logic              [  TAG_W-1:0] rob_tag,
    input logic                            cpl_valid,
    input logic              [TOKEN_W-1:0] cpl_token
);

  // Assertions wait for the unit's first reset
  logic reset_seen;

  atl_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // Claimed message still to complete
  logic             claim;
  logic             open_q;
  logic [TAG_W-1:0] open_tag_q;

  assign claim = evt_valid && (verdict == atl_pkg::VERDICT_CLAIM);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (claim || cpl_valid) begin
      open_q <= claim;
    end
  end

  always_ff @(posedge clk) begin
    if (claim) begin
      open_tag_q <= evt_tag;
    end
  end

  // Full rate except in a steal cycle of the table. The ready holds rst_n,
  // whose copy rises at a clock edge, so its sampled value is compared too.
  a_ready_unless_steal :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   rx_ready == (rst_n && !ctx_steal));

  a_rob_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   rob_valid |-> open_q && rob_tag == open_tag_q);

  a_cpl_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   cpl_valid |-> open_q && cpl_token == TOKEN_W'(open_tag_q));

  a_one_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) claim && open_q |-> cpl_valid);

  c_back_to_back_claims :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && claim ##1 claim);

endmodule

bind atl_rsp_match atl_rsp_match_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_rsp_match_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rx_ready (rx.ready),
    .ctx_steal(rsp.ctx_steal),
    .evt_valid(rsp.evt_valid),
    .evt_tag  (rsp.evt_tag),
    .verdict  (rsp.verdict),
    .rob_valid(rob_data.valid),
    .rob_tag  (rob_data.tag),
    .cpl_valid(cpl.valid),
    .cpl_token(cpl.token)
);

// Cover point of the verification plan inside the request queue head
module atl_ingress_tx_cover (
    input logic clk,
    input logic rst_n,
    input logic head_link,
    input logic lane_ready,
    input logic abort_req
);

  // Failure while the head waits for link credit
  c_fail_while_waiting_credit :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && head_link && !lane_ready ##1 abort_req);

endmodule

bind atl_ingress_tx atl_ingress_tx_cover u_ingress_tx_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .head_link (head_link),
    .lane_ready(lane_ready),
    .abort_req (abort_req)
);

// Bound checker of atl_link: credits, lanes, RX queues and the low-power handshake
module atl_link_chk #(
    parameter bit          HAS_COMPLETER = 1'b0,
    parameter int unsigned RX_DEPTH_VC0  = 32,
    parameter int unsigned RX_DEPTH_VC1  = 64
) (
    input logic         clk,
    input logic         rst_n,
    input logic         port_en,
    input logic         tl_tx_d_valid,
    input logic         tl_tx_d_sop,
    input logic         tl_tx_d_eop,
    input logic         tl_tx_d_vc,
    input logic [127:0] tl_tx_d_hdr,
    input logic         tl_tx_h_valid,
    input logic [  1:0] lk_tx_credit_vc0,
    input logic [  1:0] lk_tx_credit_vc1,
    input logic         lk_rx_d_valid,
    input logic         lk_rx_d_vc,
    input logic         lk_rx_h_valid,
    input logic [  1:0] tl_rx_credit_vc0,
    input logic [  1:0] tl_rx_credit_vc1,
    input logic         tl_ready,
    input logic         lp_req,
    input logic         lp_ack,
    input logic         lp_block,
    input logic [ 15:0] rx_count_vc0,
    input logic [ 15:0] rx_count_vc1,
    input logic         vc1_verdict_push,
    input logic         vc1_verdict_room,
    input logic [  1:0] out_valid,
    input logic [  1:0] out_ready,
    input logic [  1:0] out_sop,
    input logic [  1:0] out_eop,
    input logic [  3:0] out_beats_m1,
    input logic [  5:0] out_mtype,
    input logic [  1:0] inb_len
);

  import atl_pkg::*;

  function automatic int beats_of(logic [127:0] bits);
    // Only type, status and length decide the beats
    /* verilator lint_off UNUSEDSIGNAL */
    atl_hdr_t hdr;
    /* verilator lint_on UNUSEDSIGNAL */
    hdr = atl_hdr_t'(bits);
    if (hdr.mtype == MSG_WR_REQ) return int'(hdr.len) + 1;
    if ((hdr.mtype == MSG_RD_RSP) && (hdr.status == RSP_OKAY)) return int'(hdr.len) + 1;
    return 1;
  endfunction

  // Checks run while the unit is out of reset and its ports are enabled. The
  // registered reset leaves rst_n unknown for the first edges of a
  // simulation, while port_en follows the reset input at once.
  logic live;

  assign live = rst_n && port_en;

  // Shadow of the credits each side holds
  int   tx_credit   [2];
  int   rx_credit   [2];
  logic d_in_message;
  int   d_sop_beats;

  assign d_sop_beats = (tl_tx_d_valid && tl_tx_d_sop) ? beats_of(tl_tx_d_hdr) : 0;

  always_ff @(posedge clk) begin
    if (!rst_n || !tl_ready) begin
      tx_credit[0] <= 0;
      tx_credit[1] <= 0;
      rx_credit[0] <= 0;
      rx_credit[1] <= 0;
    end else begin
      tx_credit[0] <= tx_credit[0] + int'(lk_tx_credit_vc0) -
          ((tl_tx_d_valid && tl_tx_d_vc == 1'b0) ? 1 : 0) - (tl_tx_h_valid ? 1 : 0);
      tx_credit[1] <= tx_credit[1] + int'(lk_tx_credit_vc1) -
          ((tl_tx_d_valid && tl_tx_d_vc == 1'b1) ? 1 : 0);
      rx_credit[0] <= rx_credit[0] + int'(tl_rx_credit_vc0) -
          ((lk_rx_d_valid && lk_rx_d_vc == 1'b0) ? 1 : 0) - (lk_rx_h_valid ? 1 : 0);
      rx_credit[1] <= rx_credit[1] + int'(tl_rx_credit_vc1) -
          ((lk_rx_d_valid && lk_rx_d_vc == 1'b1) ? 1 : 0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_in_message <= 1'b0;
    end else if (tl_tx_d_valid) begin
      d_in_message <= !tl_tx_d_eop;
    end
  end

  // Credits
  a_tx_vc0_credit :
  assert property (@(posedge clk) disable iff (!live)
      (tl_tx_d_valid || tl_tx_h_valid) |->
      (tx_credit[0] >= ((tl_tx_d_vc == 1'b0) ? d_sop_beats : 0) + (tl_tx_h_valid ? 1 : 0)));
  a_tx_vc1_credit :
  assert property (@(posedge clk) disable iff (!live)
      (tl_tx_d_valid && tl_tx_d_vc == 1'b1) |-> (tx_credit[1] >= d_sop_beats));
  a_tx_credit_positive :
  assert property (@(posedge clk) disable iff (!live) (tx_credit[0] >= 0) && (tx_credit[1] >= 0));
  a_rx_sent_within_credit :
  assert property (@(posedge clk) disable iff (!live) (rx_credit[0] >= 0) && (rx_credit[1] >= 0));
  a_rx_credit_within_depth :
  assert property (@(posedge clk) disable iff (!live)
      (rx_credit[0] <= int'(RX_DEPTH_VC0)) && (rx_credit[1] <= int'(RX_DEPTH_VC1)));

  // Lanes
  a_data_lane_continues :
  assert property (@(posedge clk) disable iff (!live) tl_tx_d_valid && d_in_message |-> !tl_tx_d_sop);
  a_data_lane_no_interleave :
  assert property (@(posedge clk) disable iff (!live) tl_tx_d_valid && !d_in_message |-> tl_tx_d_sop);

  // RX queues
  a_rx_vc0_depth :
  assert property (@(posedge clk) disable iff (!live) rx_count_vc0 <= 16'(RX_DEPTH_VC0));
  a_rx_vc1_depth :
  assert property (@(posedge clk) disable iff (!live) rx_count_vc1 <= 16'(RX_DEPTH_VC1));

  // A verdict FIFO is sized for half its queue and never fills
  a_rx_vc1_verdict_room :
  assert property (@(posedge clk) disable iff (!live) vc1_verdict_push |-> vc1_verdict_room);

  // The head register of a verdict FIFO is filled before its store
  a_rx_vc1_verdict_head :
  assert property (@(posedge clk) disable iff (!live)
      u_rx.u_vc1.g_frame.store_valid |-> u_rx.u_vc1.g_frame.head_valid_q);

  // The VC 0 queue frames its messages only in the bridge build
  if (HAS_COMPLETER) begin : g_vc0_verdict
    logic [1:0] inb_want_m1;

    assign inb_want_m1 = (out_mtype[2:0] == 3'(MSG_WR_REQ)) ? inb_len : 2'd0;

    a_rx_vc0_verdict_room :
    assert property (@(posedge clk) disable iff (!live)
        u_rx.g_inbound.u_vc0.g_frame.verdict_push |-> u_rx.g_inbound.u_vc0.g_frame.verdict_room);
    a_rx_vc0_verdict_head :
    assert property (@(posedge clk) disable iff (!live)
        u_rx.g_inbound.u_vc0.g_frame.store_valid |-> u_rx.g_inbound.u_vc0.g_frame.head_valid_q);

    // A request that keeps its type has the beats that its header asks for
    a_inb_fits_header :
    assert property (@(posedge clk) disable iff (!live)
        out_valid[0] && out_ready[0] && out_sop[0] && (out_mtype[2:0] != 3'd7) |->
        (out_beats_m1[1:0] == inb_want_m1));
  end else begin : g_no_inbound
    // Requests are dropped in the requester build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_inb_len;
    assign unused_inb_len = ^inb_len;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Streams to the matcher (1) and the completer (0) carry whole messages, and
  // a message that keeps a known type has exactly the beats it announces. On
  // VC 0 a header-lane message can sit between the beats of a write.
  for (genvar vc = 0; vc < 2; vc++) begin : g_out
    logic       take;
    logic       inner;
    logic       beat;
    logic       open_q;
    logic       known_q;
    logic [1:0] want_q;
    logic [2:0] beats_q;

    assign take  = out_valid[vc] && out_ready[vc];
    assign inner = (vc == 0) && open_q && out_sop[vc] && out_eop[vc];
    assign beat  = take && !inner;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_q <= 1'b0;
      end else if (beat) begin
        open_q <= !out_eop[vc];
      end
    end

    always_ff @(posedge clk) begin
      if (beat && out_sop[vc]) begin
        known_q <= (out_mtype[3*vc+:3] != 3'd7);
        want_q  <= out_beats_m1[2*vc+:2];
        beats_q <= 3'd1;
      end else if (beat) begin
        beats_q <= beats_q + 3'd1;
      end
    end

    a_out_starts_after_eop :
    assert property (@(posedge clk) disable iff (!live) beat && !open_q |-> out_sop[vc]);
    a_out_no_start_inside :
    assert property (@(posedge clk) disable iff (!live) beat && open_q |-> !out_sop[vc]);
    a_out_one_beat_known :
    assert property (@(posedge clk) disable iff (!live)
        take && out_sop[vc] && out_eop[vc] && (out_mtype[3*vc+:3] != 3'd7) |->
        (out_beats_m1[2*vc+:2] == 2'd0));
    a_out_real_beats :
    assert property (@(posedge clk) disable iff (!live)
        beat && !out_sop[vc] && out_eop[vc] && known_q |-> (beats_q == 3'(want_q)));
  end

  // Ready and reset
  //
  // port_en clears every handshake output at the first edge of a reset, and
  // tl_ready rises one cycle after the unit leaves reset. The rise is checked
  // against the unit's own reset flop, because the testbench may drive rst_n
  // in the same step as a clock edge.
  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !tl_ready);
  a_idle_after_port_en :
  assert property (@(posedge clk) !port_en |=> !tl_ready && !tl_tx_d_valid && !tl_tx_h_valid &&
      (tl_rx_credit_vc0 == '0) && (tl_rx_credit_vc1 == '0) && !lp_req);
  a_ready_rises_after_reset :
  assert property (@(posedge clk) disable iff (!port_en) $rose(
      tl_ready
  ) |-> $past(
      rst_n
  ) && !$past(
      rst_n, 2
  ));
  a_no_credit_before_ready :
  assert property (@(posedge clk) disable iff (!live)
      !tl_ready |-> (tl_rx_credit_vc0 == '0) && (tl_rx_credit_vc1 == '0));
  a_nothing_sent_before_ready :
  assert property (@(posedge clk) disable iff (!live) !tl_ready |-> !tl_tx_d_valid && !tl_tx_h_valid);

  // Low-power handshake
  a_req_rises_with_ack_low :
  assert property (@(posedge clk) disable iff (!live) $rose(lp_req) |-> !lp_ack);
  a_block_while_req :
  assert property (@(posedge clk) disable iff (!live) lp_req |-> lp_block);
  a_block_until_ack_low :
  assert property (@(posedge clk) disable iff (!live) lp_ack |-> lp_block);
  a_block_falls_after_ack :
  assert property (@(posedge clk) disable iff (!live) $fell(
      lp_block
  ) |-> !$past(
      lp_ack
  ) && !lp_req);
  a_nothing_starts_while_blocked :
  assert property (@(posedge clk) disable iff (!live) $past(
      lp_block
  ) |-> !tl_tx_h_valid && !(tl_tx_d_valid && tl_tx_d_sop));
  a_nothing_starts_while_ack :
  assert property (@(posedge clk) disable iff (!live) $past(
      lp_ack
  ) |-> !tl_tx_h_valid && !(tl_tx_d_valid && tl_tx_d_sop));
  a_link_acks_only_on_req :
  assert property (@(posedge clk) disable iff (!live) $rose(lp_ack) |-> $past(lp_req));

endmodule

bind atl_link atl_link_chk #(
    .HAS_COMPLETER(HAS_COMPLETER),
    .RX_DEPTH_VC0 (RX_DEPTH_VC0),
    .RX_DEPTH_VC1 (RX_DEPTH_VC1)
) u_link_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .port_en         (port_en),
    .tl_tx_d_valid   (tl_tx_d_valid),
    .tl_tx_d_sop     (tl_tx_d_sop),
    .tl_tx_d_eop     (tl_tx_d_eop),
    .tl_tx_d_vc      (tl_tx_d_vc),
    .tl_tx_d_hdr     (tl_tx_d_hdr),
    .tl_tx_h_valid   (tl_tx_h_valid),
    .lk_tx_credit_vc0(lk_tx_credit_vc0),
    .lk_tx_credit_vc1(lk_tx_credit_vc1),
    .lk_rx_d_valid   (lk_rx_d_valid),
    .lk_rx_d_vc      (lk_rx_d_vc),
    .lk_rx_h_valid   (lk_rx_h_valid),
    .tl_rx_credit_vc0(tl_rx_credit_vc0),
    .tl_rx_credit_vc1(tl_rx_credit_vc1),
    .tl_ready        (tl_ready),
    .lp_req          (lp_req),
    .lp_ack          (lp_ack),
    .lp_block        (lp_block),
    .rx_count_vc0    (16'(u_rx.count_vc0)),
    .rx_count_vc1    (16'(u_rx.count_vc1)),
    .vc1_verdict_push(u_rx.u_vc1.g_frame.verdict_push),
    .vc1_verdict_room(u_rx.u_vc1.g_frame.verdict_room),
    .out_valid       ({rsp.valid, inb.valid}),
    .out_ready       ({rsp.ready, inb.ready}),
    .out_sop         ({rsp.sop, inb.sop}),
    .out_eop         ({rsp.eop, inb.eop}),
    .out_beats_m1    ({rsp.beats_m1, inb.beats_m1}),
    .out_mtype       ({3'(rsp.hdr.mtype), 3'(inb.hdr.mtype)}),
    .inb_len         (inb.hdr.len)
);

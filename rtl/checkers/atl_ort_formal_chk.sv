// Tag lifecycle properties of the table, the same ones the formal harness proves
module atl_ort_formal_chk #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_RELEASE = 5,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned TOKEN_W = TAG_W + 1,
    localparam int unsigned GEN_W = atl_pkg::GEN_W,
    localparam int unsigned SESSION_W = atl_pkg::SESSION_W
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                session_valid,
    input logic                 [  SESSION_W-1:0]              session,
    input atl_pkg::link_state_e [   NUM_TAGS-1:0]              link_q,
    input logic                 [   NUM_TAGS-1:0][  GEN_W-1:0] gen_q,
    input logic                 [   NUM_TAGS-1:0]              ret_busy_q,
    input logic                                                free_valid,
    input logic                 [      TAG_W-1:0]              free_tag,
    input logic                                                alloc_valid,
    input logic                 [      TAG_W-1:0]              alloc_tag,
    input logic                 [      GEN_W-1:0]              alloc_gen,
    input logic                                                tx_req_valid,
    input logic                                                tx_req_send,
    input logic                                                tx_req_abort,
    input logic                 [      TAG_W-1:0]              tx_req_tag,
    input logic                                                tx_grant,
    input logic                                                tx_discard,
    input logic                                                evt_valid,
    input logic                 [      TAG_W-1:0]              evt_tag,
    input logic                 [      GEN_W-1:0]              evt_gen,
    input logic                 [  SESSION_W-1:0]              evt_session,
    input logic                                                evt_src_match,
    input logic                                                evt_fits,
    input atl_pkg::verdict_e                                   verdict,
    input logic                 [            1:0]              lane_valid,
    input logic                 [            1:0][  TAG_W-1:0] lane_tag,
    input atl_pkg::abort_kind_e [            1:0]              lane_kind,
    input logic                 [            1:0]              lane_accepted,
    input logic                                                ret_valid,
    input logic                 [      TAG_W-1:0]              ret_tag,
    input logic                 [            2:0]              cpl_valid,
    input logic                 [            2:0][TOKEN_W-1:0] cpl_token,
    input logic                 [NUM_RELEASE-1:0]              release_valid,
    input logic                 [NUM_RELEASE-1:0][  TAG_W-1:0] release_tag,
    input logic                 [   NUM_TAGS-1:0]              release_pending,
    input logic                 [        TAG_W:0]              tags_free,
    input logic                 [   NUM_TAGS-1:0]              live,
    input logic                 [   NUM_TAGS-1:0]              quarantined
);

  // Assertions wait for the unit's first reset
  logic reset_seen;

  atl_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  import atl_pkg::*;

  function automatic logic [NUM_TAGS-1:0] decode(input logic valid, input logic [TAG_W-1:0] tag);
    return valid ? (NUM_TAGS'(1) << tag) : '0;
  endfunction

  // Events
  logic                claim;
  logic                late;
  logic [         1:0] lane_drain;
  logic [         3:0] cpl_all;
  logic [NUM_TAGS-1:0] alloc_hit;
  logic [NUM_TAGS-1:0] grant_hit;
  logic [NUM_TAGS-1:0] claim_hit;
  logic [NUM_TAGS-1:0] late_hit;
  logic [NUM_TAGS-1:0] drain_hit;
  logic [NUM_TAGS-1:0] lane_cpl_hit;
  logic [NUM_TAGS-1:0] cpl_hit;
  logic [NUM_TAGS-1:0] leave_hit;
  logic [NUM_TAGS-1:0] ret_hit;
  logic [NUM_TAGS-1:0] release_hit;

  assign claim = evt_valid && verdict == VERDICT_CLAIM;
  assign late = evt_valid && verdict == VERDICT_LATE;
  assign lane_drain[0] = lane_accepted[0] && lane_kind[0] == RELEASE_DRAIN;
  assign lane_drain[1] = lane_accepted[1] && lane_kind[1] == RELEASE_DRAIN;
  assign cpl_all = {claim, cpl_valid};

  assign alloc_hit = decode(alloc_valid, alloc_tag);
  assign grant_hit = decode(tx_grant, tx_req_tag);
  assign claim_hit = decode(claim, evt_tag);
  assign late_hit = decode(late, evt_tag);
  assign drain_hit = decode(lane_drain[0], lane_tag[0]) | decode(lane_drain[1], lane_tag[1]);
  assign lane_cpl_hit = decode(
      cpl_valid[0], cpl_token[0][TAG_W-1:0]
  ) | decode(
      cpl_valid[1], cpl_token[1][TAG_W-1:0]
  );
  assign cpl_hit = claim_hit | lane_cpl_hit | decode(cpl_valid[2], cpl_token[2][TAG_W-1:0]);
  assign leave_hit = decode(tx_discard, tx_req_tag) | claim_hit | late_hit | drain_hit;
  assign ret_hit = decode(ret_valid, ret_tag);

  always_comb begin
    release_hit = '0;
    for (int port = 0; port < NUM_RELEASE; port++) begin
      release_hit |= decode(release_valid[port], release_tag[port]);
    end
  end

  // Shadow of each tag
  logic [NUM_TAGS-1:0]            on_link_q;
  logic [NUM_TAGS-1:0]            sent_q;
  logic [NUM_TAGS-1:0]            done_q;
  logic [NUM_TAGS-1:0]            returning_q;
  logic [NUM_TAGS-1:0]            quarantined_q;
  logic [NUM_TAGS-1:0]            listed_q;
  logic [NUM_TAGS-1:0][GEN_W-1:0] shadow_gen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      on_link_q     <= '0;
      sent_q        <= '0;
      done_q        <= '1;
      returning_q   <= '0;
      quarantined_q <= '0;
      listed_q      <= '1;
      shadow_gen_q  <= '0;
    end else begin
      on_link_q <= (on_link_q & ~leave_hit) | alloc_hit;
      sent_q <= (sent_q | grant_hit) & ~alloc_hit;
      done_q <= (done_q | cpl_hit) & ~alloc_hit;
      returning_q <= (returning_q & ~ret_hit) | alloc_hit;
      quarantined_q <= (quarantined_q | (lane_cpl_hit & (sent_q | grant_hit))) &
          ~(late_hit | drain_hit);
      listed_q <= (listed_q | release_hit) & ~alloc_hit;
      if (alloc_valid) begin
        shadow_gen_q[alloc_tag] <= alloc_gen;
      end
    end
  end

  logic [NUM_TAGS-1:0] in_use;
  logic [NUM_TAGS-1:0] lane_live;
  logic [         1:0] lane_release_due;
  logic                rsp_current;

  assign in_use = on_link_q | returning_q;
  assign rsp_current = session_valid && evt_session == session && evt_gen == shadow_gen_q[evt_tag];
  assign lane_live = decode(
      lane_valid[0] && lane_kind[0] != RELEASE_DRAIN && on_link_q[lane_tag[0]] &&
             !done_q[lane_tag[0]],
      lane_tag[0]
  ) | decode(
      lane_valid[1] && lane_kind[1] != RELEASE_DRAIN && on_link_q[lane_tag[1]] &&
             !done_q[lane_tag[1]],
      lane_tag[1]
  );
  assign lane_release_due[0] = lane_valid[0] && lane_kind[0] == RELEASE_DRAIN &&
      quarantined_q[lane_tag[0]] && !late_hit[lane_tag[0]];
  assign lane_release_due[1] = lane_valid[1] && lane_kind[1] == RELEASE_DRAIN &&
      quarantined_q[lane_tag[1]] && !late_hit[lane_tag[1]] &&
      !(lane_drain[0] && lane_tag[0] == lane_tag[1]);

  link_state_e [NUM_TAGS-1:0] link_expected;

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_expected
    assign link_expected[tag] = !on_link_q[tag] ? LINK_FREE :
        !sent_q[tag] ? (done_q[tag] ? LINK_ABORTED_UNSENT : LINK_PENDING) :
        !done_q[tag] ? LINK_OUTSTANDING : LINK_QUARANTINED;
  end

  // Neighbour rules
  a_alloc_head :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   alloc_valid |-> free_valid && alloc_tag == free_tag);

  a_tx_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   tx_req_valid |-> on_link_q[tx_req_tag] && !sent_q[tx_req_tag]);

  a_return_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   ret_valid |-> returning_q[ret_tag] && done_q[ret_tag]);

  // No tag reuse
  a_alloc_unused :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   alloc_valid |-> !in_use[alloc_tag] && done_q[alloc_tag])
  else $error("tag %0d allocated while in use", alloc_tag);

  a_head_listed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) free_valid |-> listed_q[free_tag]);

  a_listed_unused :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (listed_q & in_use) == '0);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (release_hit & listed_q) == '0 && $countones(
      release_hit
  ) == $countones(
      release_valid
  ));

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(tags_free) + $countones(
      release_pending
  ) == $countones(
      listed_q
  ));

  // Exactly-once completion
  a_cpl_link_token :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   (!cpl_valid[0] || cpl_token[0] < TOKEN_W'(NUM_TAGS)) &&
                   (!cpl_valid[1] || cpl_token[1] < TOKEN_W'(NUM_TAGS)) &&
                   (!cpl_valid[2] || cpl_token[2] < TOKEN_W'(NUM_TAGS)));

  a_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(
      cpl_hit
  ) == $countones(
      cpl_all
  ) && (cpl_hit & ~(on_link_q & ~done_q)) == '0)
  else $error("second completion or completion of an idle tag (%b)", cpl_hit);

  a_leave_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (leave_hit & ~(done_q | cpl_hit)) == '0);

  a_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) live == (on_link_q & ~done_q));

  // Generations
  a_alloc_gen :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   alloc_valid |-> alloc_gen == shadow_gen_q[alloc_tag] + 1'b1);

  a_claim_current :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   claim |-> rsp_current && evt_src_match && evt_fits && sent_q[evt_tag] &&
                   !quarantined_q[evt_tag])
  else $error("tag %0d claimed with generation %0d", evt_tag, evt_gen);

  a_late_current :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   late |-> rsp_current && evt_src_match && quarantined_q[evt_tag]);

  // Quarantine entry and exit
  a_quarantine :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) quarantined == quarantined_q);

  // Progress in the cycle an event arrives
  a_claim_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   evt_valid && rsp_current && evt_src_match && evt_fits &&
                   on_link_q[evt_tag] && sent_q[evt_tag] && !done_q[evt_tag] |-> claim);

  a_late_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   evt_valid && rsp_current && evt_src_match && quarantined_q[evt_tag] |-> late);

  a_abort_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (lane_live & ~cpl_hit) == '0);

  a_head_abort_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   tx_req_valid && tx_req_abort && !done_q[tx_req_tag] |-> cpl_hit[tx_req_tag]);

  // A queued head is granted only when it can launch, and discarded once aborted with or
  // without req_send
  a_tx_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   tx_grant == (tx_req_valid && tx_req_send && !tx_req_abort && !done_q[tx_req_tag]));

  a_tx_discard :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   tx_discard == (tx_req_valid && (tx_req_abort || done_q[tx_req_tag])));

  a_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (lane_release_due & ~lane_drain) == '0);

  // Table state against the shadow
  a_link_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) link_q == link_expected);

  a_gen :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) gen_q == shadow_gen_q);

  a_return_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ret_busy_q == returning_q);
endmodule

bind atl_ort atl_ort_formal_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_ort_formal_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .session_valid  (cfg.session_valid),
    .session        (cfg.session),
    .link_q         (link_q),
    .gen_q          (gen_q),
    .ret_busy_q     (ret_busy_q),
    .free_valid     (alloc.free_valid),
    .free_tag       (alloc.free_tag),
    .alloc_valid    (alloc.valid),
    .alloc_tag      (alloc.tag),
    .alloc_gen      (alloc.gen),
    .tx_req_valid   (tx.req_valid),
    .tx_req_send    (tx.req_send),
    .tx_req_abort   (tx.req_abort),
    .tx_req_tag     (tx.req_tag),
    .tx_grant       (tx.grant),
    .tx_discard     (tx.discard),
    .evt_valid      (rsp.evt_valid),
    .evt_tag        (rsp.evt_tag),
    .evt_gen        (rsp.evt_gen),
    .evt_session    (rsp.evt_session),
    .evt_src_match  (rsp.evt_src_match),
    .evt_fits       (rsp.evt_fits),
    .verdict        (rsp.verdict),
    .lane_valid     ({abort_write.valid, abort_read.valid}),
    .lane_tag       ({abort_write.tag, abort_read.tag}),
    .lane_kind      ({abort_write.kind, abort_read.kind}),
    .lane_accepted  ({abort_write.accepted, abort_read.accepted}),
    .ret_valid      (ret.valid),
    .ret_tag        (ret.tag),
    .cpl_valid      ({cpl_head.valid, cpl_write.valid, cpl_read.valid}),
    .cpl_token      ({cpl_head.token, cpl_write.token, cpl_read.token}),
    .release_valid  (release_valid),
    .release_tag    (release_tag),
    .release_pending(u_free.pending_q),
    .tags_free      (tags_free),
    .live           (tagstate.live),
    .quarantined    (tagstate.quarantined)
);

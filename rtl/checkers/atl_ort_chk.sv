// Assertions on the outstanding-request table
module atl_ort_chk #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_RELEASE = 5,
    parameter int unsigned LOG_WAIT_LIMIT = 16,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned TOKEN_W = TAG_W + 1,
    localparam int unsigned GEN_W = atl_pkg::GEN_W
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input atl_pkg::link_state_e [   NUM_TAGS-1:0]              link_q,
    input logic                 [   NUM_TAGS-1:0][  GEN_W-1:0] gen_q,
    input logic                 [   NUM_TAGS-1:0]              ret_busy_q,
    input logic                                                free_valid,
    input logic                 [      TAG_W-1:0]              free_tag,
    input logic                 [      GEN_W-1:0]              free_gen,
    input logic                                                alloc_valid,
    input logic                 [      TAG_W-1:0]              alloc_tag,
    input logic                 [      GEN_W-1:0]              alloc_gen,
    input logic                                                tx_req_valid,
    input logic                                                tx_req_send,
    input logic                                                tx_req_abort,
    input logic                 [      TAG_W-1:0]              tx_req_tag,
    input logic                                                tx_grant,
    input logic                                                tx_discard,
    input logic                                                ret_valid,
    input logic                 [      TAG_W-1:0]              ret_tag,
    input logic                 [NUM_RELEASE-1:0]              release_valid,
    input logic                 [NUM_RELEASE-1:0][  TAG_W-1:0] release_tag,
    input logic                                                push_valid,
    input logic                                                push_ready,
    input logic                 [            2:0]              cpl_valid,
    input logic                 [            2:0][TOKEN_W-1:0] cpl_token,
    input logic                                                evt_valid,
    input logic                 [      TAG_W-1:0]              evt_tag,
    input logic                 [      GEN_W-1:0]              evt_gen,
    input atl_pkg::verdict_e                                   verdict,
    input logic                 [   NUM_TAGS-1:0]              live,
    input logic                 [   NUM_TAGS-1:0]              quarantined,
    input logic                 [        TAG_W:0]              tags_quarantined,
    input logic                 [            1:0]              capture_valid,
    input logic                 [            1:0][  TAG_W-1:0] capture_tag,
    input logic                 [            1:0]              log_lost,
    input logic                                                port_busy,
    input logic                                                log_steal,
    input logic                                                log_read_en,
    input logic                 [      TAG_W-1:0]              log_read_tag,
    input logic                                                log_valid,
    input logic                 [atl_pkg::TAG_W-1:0]           log_tag
);

  // Assertions wait for the unit's first reset
  logic reset_seen;

  atl_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  import atl_pkg::*;

  // Free-list shadow, covering the release set, the FIFO and the reset counter
  logic [NUM_TAGS-1:0] in_list_q;
  logic [NUM_TAGS-1:0] release_mask;

  always_comb begin
    release_mask = '0;
    for (int port = 0; port < NUM_RELEASE; port++) begin
      if (release_valid[port]) begin
        release_mask |= NUM_TAGS'(1) << release_tag[port];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_list_q <= '1;
    end else if (alloc_valid || (|release_valid)) begin
      in_list_q <= (in_list_q | release_mask) & ~(alloc_valid ? NUM_TAGS'(1) << alloc_tag : '0);
    end
  end

  for (genvar port = 0; port < NUM_RELEASE; port++) begin : g_release
    a_release_once :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     release_valid[port] |-> !in_list_q[release_tag[port]])
    else $error("tag %0d released while already free", release_tag[port]);

    logic             released_q;
    logic [TAG_W-1:0] released_tag_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        released_q <= 1'b0;
      end else begin
        released_q <= release_valid[port];
      end
      released_tag_q <= release_tag[port];
    end

    a_release_idle :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     released_q |->
                     link_q[released_tag_q] == LINK_FREE && !ret_busy_q[released_tag_q]);

    for (genvar other = port + 1; other < NUM_RELEASE; other++) begin : g_pair
      a_release_distinct :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                       release_valid[port] && release_valid[other] |->
                       release_tag[port] != release_tag[other]);
    end
  end

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push_valid |-> push_ready);

  // Allocation
  a_free_head :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   free_valid |-> in_list_q[free_tag] && link_q[free_tag] == LINK_FREE &&
                   !ret_busy_q[free_tag] && free_gen == gen_q[free_tag] + 1'b1);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   alloc_valid |-> free_valid && alloc_tag == free_tag && alloc_gen == free_gen &&
                   link_q[alloc_tag] == LINK_FREE && !ret_busy_q[alloc_tag]);

  // Send and discard
  a_grant_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   tx_grant |-> link_q[tx_req_tag] == LINK_PENDING);

  a_head_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   tx_req_valid |-> link_q[tx_req_tag] == LINK_PENDING ||
                   link_q[tx_req_tag] == LINK_ABORTED_UNSENT);

  // A head that can launch, is aborted or is ABORTED_UNSENT gets exactly one answer, and
  // a PENDING head that cannot launch gets none
  a_head_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   tx_req_valid && (tx_req_send || tx_req_abort ||
                   link_q[tx_req_tag] == LINK_ABORTED_UNSENT) |-> tx_grant != tx_discard);

  a_head_waits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   tx_req_valid && !tx_req_send && !tx_req_abort &&
                   link_q[tx_req_tag] == LINK_PENDING |-> !tx_grant && !tx_discard);

  a_grant_send :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   tx_grant |-> tx_req_valid && tx_req_send && !tx_req_abort);

  a_discard_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   tx_discard |-> tx_req_valid && !tx_grant);

  // Return done
  a_return_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ret_valid |-> ret_busy_q[ret_tag]);

  // A completion always comes with a state change of its tag
  logic                 [2:0]            cpl_valid_q;
  logic                 [2:0][TAG_W-1:0] cpl_tag_q;
  atl_pkg::link_state_e [2:0]            cpl_state_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid_q <= '0;
    end else begin
      cpl_valid_q <= cpl_valid;
    end
    for (int source = 0; source < 3; source++) begin
      cpl_tag_q[source]   <= cpl_token[source][TAG_W-1:0];
      cpl_state_q[source] <= link_q[cpl_token[source][TAG_W-1:0]];
    end
  end

  for (genvar source = 0; source < 3; source++) begin : g_cpl
    a_cpl_link_tag :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     cpl_valid[source] |-> cpl_token[source] < TOKEN_W'(NUM_TAGS));

    a_cpl_changed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     cpl_valid_q[source] |-> link_q[cpl_tag_q[source]] != cpl_state_q[source]);
  end

  a_cpl_lanes_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   cpl_valid[0] && cpl_valid[1] |-> cpl_token[0] != cpl_token[1]);

  // Claims only on the current generation
  a_claim_gen :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   evt_valid && verdict == VERDICT_CLAIM |->
                   gen_q[evt_tag] == evt_gen && link_q[evt_tag] == LINK_OUTSTANDING);

  a_quarantine_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tags_quarantined == ($bits(
      tags_quarantined
  ))'($countones(
      quarantined
  )));

  // Error log queue, against a shadow queue of captured tags
  localparam int unsigned LOG_QUEUE_DEPTH = 8;
  localparam int unsigned SHADOW_DEPTH = 16;
  localparam int unsigned SHADOW_W = $clog2(SHADOW_DEPTH);

  logic [SHADOW_DEPTH-1:0][TAG_W-1:0] shadow_tag_q;
  logic [    SHADOW_W-1:0]            shadow_head_q;
  logic [      SHADOW_W:0]            shadow_count_q;
  logic [             1:0]            captured;
  logic                               tag_queued_alloc;
  logic                               tag_queued_free;

  assign captured = capture_valid & ~log_lost;

  logic [SHADOW_W-1:0] shadow_tail;
  logic [SHADOW_W-1:0] shadow_second;

  assign shadow_tail   = shadow_head_q + SHADOW_W'(shadow_count_q);
  assign shadow_second = shadow_tail + SHADOW_W'(captured[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_head_q  <= '0;
      shadow_count_q <= '0;
    end else begin
      if (captured[0]) begin
        shadow_tag_q[shadow_tail] <= capture_tag[0];
      end
      if (captured[1]) begin
        shadow_tag_q[shadow_second] <= capture_tag[1];
      end
      shadow_head_q  <= shadow_head_q + SHADOW_W'(log_read_en);
      shadow_count_q <= shadow_count_q + (SHADOW_W + 1)'(captured[0]) +
          (SHADOW_W + 1)'(captured[1]) - (SHADOW_W + 1)'(log_read_en);
    end
  end

  always_comb begin
    tag_queued_alloc = 1'b0;
    tag_queued_free  = 1'b0;
    for (int e = 0; e < SHADOW_DEPTH; e++) begin
      if ((SHADOW_W + 1)'(e) < shadow_count_q) begin
        if (shadow_tag_q[shadow_head_q+SHADOW_W'(e)] == alloc_tag) begin
          tag_queued_alloc = 1'b1;
        end
        if (shadow_tag_q[shadow_head_q+SHADOW_W'(e)] == free_tag) begin
          tag_queued_free = 1'b1;
        end
      end
    end
  end

  a_log_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   shadow_count_q <= (SHADOW_W + 1)'(LOG_QUEUE_DEPTH));

  // A capture is dropped only when the queue is full
  a_log_lost_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   log_lost[0] |-> capture_valid[0] &&
                   shadow_count_q == (SHADOW_W + 1)'(LOG_QUEUE_DEPTH));
  a_log_lost_full_second :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   log_lost[1] |-> capture_valid[1] &&
                   shadow_count_q + (SHADOW_W + 1)'(captured[0]) ==
                   (SHADOW_W + 1)'(LOG_QUEUE_DEPTH));

  // Oldest capture first, read whenever the matcher leaves the port idle
  a_log_read_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   log_read_en |-> shadow_count_q != '0 &&
                   log_read_tag == shadow_tag_q[shadow_head_q]);
  a_log_read_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) log_read_en |-> !port_busy);
  a_log_read_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   shadow_count_q != '0 && !port_busy |-> log_read_en);

  // Bounded wait of the oldest record, counted from the shadow queue. The
  // slack of two cycles leaves room for the steal flop without hiding a hang.
  localparam int unsigned LOG_WAIT_SLACK = 2;
  localparam int unsigned HEAD_WAIT_W = $clog2(LOG_WAIT_LIMIT + LOG_WAIT_SLACK + 2);

  logic [HEAD_WAIT_W-1:0] head_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_wait_q <= '0;
    end else if (shadow_count_q != '0 && !log_read_en) begin
      if (head_wait_q != '1) begin
        head_wait_q <= head_wait_q + 1'b1;
      end
    end else begin
      head_wait_q <= '0;
    end
  end

  a_log_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   head_wait_q <= HEAD_WAIT_W'(LOG_WAIT_LIMIT + LOG_WAIT_SLACK))
  else $error("log record waited %0d cycles for the context port", head_wait_q);
  a_log_steal_reads :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) log_steal |-> !port_busy && log_read_en);
  a_log_steal_after_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   log_steal |-> head_wait_q == HEAD_WAIT_W'(LOG_WAIT_LIMIT));
  // The checks over two cycles also take the sampled rst_n, because the
  // disable condition is not sampled and an attempt started at the last reset
  // edge would otherwise be judged after the reset.
  a_log_steal_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   rst_n && log_steal |=> !log_steal);

  c_log_steal :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) log_steal);

  a_log_record :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   rst_n && log_read_en |=>
                   log_valid && log_tag == atl_pkg::TAG_W'($past(log_read_tag)));
  a_log_record_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   rst_n && !log_read_en |=> !log_valid);

  // A queued tag is never handed out before its context has been read
  a_log_queued_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) free_valid |-> !tag_queued_free);
  a_log_queued_not_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) alloc_valid |-> !tag_queued_alloc);

  // State encoding
  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_tag
    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     link_q[tag] inside {LINK_FREE, LINK_PENDING, LINK_OUTSTANDING,
                                         LINK_QUARANTINED, LINK_ABORTED_UNSENT});

    a_vectors :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(live[tag] && quarantined[tag]));
  end

endmodule

bind atl_ort atl_ort_chk #(
    .NUM_TAGS      (NUM_TAGS),
    .LOG_WAIT_LIMIT(LOG_WAIT_LIMIT)
) u_ort_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .link_q          (link_q),
    .gen_q           (gen_q),
    .ret_busy_q      (ret_busy_q),
    .free_valid      (alloc.free_valid),
    .free_tag        (alloc.free_tag),
    .free_gen        (alloc.free_gen),
    .alloc_valid     (alloc.valid),
    .alloc_tag       (alloc.tag),
    .alloc_gen       (alloc.gen),
    .tx_req_valid    (tx.req_valid),
    .tx_req_send     (tx.req_send),
    .tx_req_abort    (tx.req_abort),
    .tx_req_tag      (tx.req_tag),
    .tx_grant        (tx.grant),
    .tx_discard      (tx.discard),
    .ret_valid       (ret.valid),
    .ret_tag         (ret.tag),
    .release_valid   (release_valid),
    .release_tag     (release_tag),
    .push_valid      (push_valid),
    .push_ready      (push_ready),
    .cpl_valid       ({cpl_head.valid, cpl_write.valid, cpl_read.valid}),
    .cpl_token       ({cpl_head.token, cpl_write.token, cpl_read.token}),
    .evt_valid       (rsp.evt_valid),
    .evt_tag         (rsp.evt_tag),
    .evt_gen         (rsp.evt_gen),
    .verdict         (rsp.verdict),
    .live            (tagstate.live),
    .quarantined     (tagstate.quarantined),
    .tags_quarantined(tags_quarantined),
    .capture_valid   (lane_timeout),
    .capture_tag     (lane_tag),
    .log_lost        (log_lost),
    .port_busy       (rsp.ctx_rd_en),
    .log_steal       (rsp.ctx_steal),
    .log_read_en     (log_read_en),
    .log_read_tag    (log_tag),
    .log_valid       (log.valid),
    .log_tag         (log.rec.tag)
);

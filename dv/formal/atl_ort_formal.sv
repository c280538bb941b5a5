// Formal harness of the outstanding-request table at 8 tags
module atl_ort_formal #(
    parameter int unsigned NUM_TAGS  = 8,
    parameter int unsigned NUM_DEST  = 4,
    parameter int unsigned AGE_LIMIT = 6
) (
    input logic                                                                clk,
    input logic                                                                rst_n,
    input atl_pkg::atl_cfg_t                                                   cfg,
    // Ingress
    input logic                                                                alloc_valid,
    input logic                                                                alloc_write,
    input logic                                                                tx_req_valid,
    input logic                                                                tx_req_send,
    input logic                                                                tx_req_abort,
    input logic                 [  $clog2(NUM_TAGS)-1:0]                       tx_req_tag,
    // Response matcher
    input logic                                                                ctx_rd_en,
    input logic                 [  $clog2(NUM_TAGS)-1:0]                       ctx_rd_tag,
    input logic                                                                evt_valid,
    input logic                 [  $clog2(NUM_TAGS)-1:0]                       evt_tag,
    input logic                 [    atl_pkg::GEN_W-1:0]                       evt_gen,
    input logic                 [atl_pkg::SESSION_W-1:0]                       evt_session,
    input logic                                                                evt_src_match,
    input logic                                                                evt_fits,
    // Timeout engine
    input logic                 [                   1:0]                       lane_valid,
    input logic                 [                   1:0][$clog2(NUM_TAGS)-1:0] lane_tag,
    input atl_pkg::abort_kind_e [                   1:0]                       lane_kind,
    input logic                 [                   1:0]                       lane_write,
    // Reorder buffer
    input logic                                                                ret_valid,
    input logic                 [  $clog2(NUM_TAGS)-1:0]                       ret_tag
);

  import atl_pkg::*;

  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned TOKEN_W = TAG_W + 1;
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 2);

  function automatic logic [NUM_TAGS-1:0] decode(input logic valid, input logic [TAG_W-1:0] tag);
    return valid ? (NUM_TAGS'(1) << tag) : '0;
  endfunction

  // Unit under proof
  atl_alloc_if #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST)
  ) alloc ();
  atl_tx_if #(.NUM_TAGS(NUM_TAGS)) tx ();
  atl_rsp_if #(.NUM_TAGS(NUM_TAGS)) rsp ();
  atl_abort_if #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST)
  ) abort_read ();
  atl_abort_if #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST)
  ) abort_write ();
  atl_ret_if #(.NUM_TAGS(NUM_TAGS)) ret ();
  atl_cpl_if #(.NUM_TAGS(NUM_TAGS)) cpl_read ();
  atl_cpl_if #(.NUM_TAGS(NUM_TAGS)) cpl_write ();
  atl_cpl_if #(.NUM_TAGS(NUM_TAGS)) cpl_head ();
  atl_strike_if #(.NUM_DEST(NUM_DEST)) strike ();
  atl_log_if log ();
  atl_tagstate_if #(.NUM_TAGS(NUM_TAGS)) tagstate ();

  atl_evt_t                          evt;
  logic     [                   1:0] log_lost;
  logic     [$clog2(NUM_TAGS+1)-1:0] tags_free;
  logic     [$clog2(NUM_TAGS+1)-1:0] tags_quarantined;

  atl_ort #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST)
  ) u_ort (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .alloc           (alloc),
      .tx              (tx),
      .rsp             (rsp),
      .abort_read      (abort_read),
      .abort_write     (abort_write),
      .ret             (ret),
      .cpl_read        (cpl_read),
      .cpl_write       (cpl_write),
      .cpl_head        (cpl_head),
      .strike          (strike),
      .log             (log),
      .tagstate        (tagstate),
      .evt             (evt),
      .log_lost        (log_lost),
      .tags_free       (tags_free),
      .tags_quarantined(tags_quarantined)
  );

  // Inputs; context fields are left at zero because no property reads them
  assign alloc.valid = alloc_valid;
  assign alloc.tag = alloc.free_tag;
  assign alloc.gen = alloc.free_gen;
  assign alloc.id = '0;
  assign alloc.write = alloc_write;
  assign alloc.len = '0;
  assign alloc.dest = '0;
  assign alloc.tclass = '0;
  assign alloc.prot = '0;
  assign alloc.addr = '0;

  assign tx.req_valid = tx_req_valid;
  assign tx.req_send = tx_req_send;
  assign tx.req_abort = tx_req_abort;
  assign tx.req_tag = tx_req_tag;

  assign rsp.ctx_rd_en = ctx_rd_en;
  assign rsp.ctx_rd_tag = ctx_rd_tag;
  assign rsp.evt_valid = evt_valid;
  assign rsp.evt_tag = evt_tag;
  assign rsp.evt_gen = evt_gen;
  assign rsp.evt_session = evt_session;
  assign rsp.evt_src_match = evt_src_match;
  assign rsp.evt_fits = evt_fits;

  assign abort_read.valid = lane_valid[0];
  assign abort_read.tag = lane_tag[0];
  assign abort_read.kind = lane_kind[0];
  assign abort_read.write = lane_write[0];
  assign abort_read.len = '0;
  assign abort_read.dest = '0;
  assign abort_write.valid = lane_valid[1];
  assign abort_write.tag = lane_tag[1];
  assign abort_write.kind = lane_kind[1];
  assign abort_write.write = lane_write[1];
  assign abort_write.len = '0;
  assign abort_write.dest = '0;

  assign ret.valid = ret_valid;
  assign ret.tag = ret_tag;

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Events seen at the ports
  logic [NUM_TAGS-1:0] alloc_hit;
  logic [NUM_TAGS-1:0] grant_hit;
  logic [NUM_TAGS-1:0] claim_hit;
  logic [NUM_TAGS-1:0] late_hit;
  logic [NUM_TAGS-1:0] cpl_hit;
  logic [NUM_TAGS-1:0] leave_hit;
  logic [NUM_TAGS-1:0] drain_hit;
  logic [NUM_TAGS-1:0] lane_cpl_hit;
  logic [NUM_TAGS-1:0] ret_hit;
  logic [         3:0] cpl_valid;
  logic [         1:0] lane_drain;
  logic                claim;
  logic                late;

  assign claim = evt_valid && rsp.verdict == VERDICT_CLAIM;
  assign late = evt_valid && rsp.verdict == VERDICT_LATE;
  assign lane_drain[0] = abort_read.accepted && lane_kind[0] == RELEASE_DRAIN;
  assign lane_drain[1] = abort_write.accepted && lane_kind[1] == RELEASE_DRAIN;
  assign cpl_valid = {claim, cpl_head.valid, cpl_write.valid, cpl_read.valid};

  assign alloc_hit = decode(alloc_valid, alloc.tag);
  assign grant_hit = decode(tx.grant, tx_req_tag);
  assign claim_hit = decode(claim, evt_tag);
  assign late_hit = decode(late, evt_tag);
  assign drain_hit = decode(lane_drain[0], lane_tag[0]) | decode(lane_drain[1], lane_tag[1]);
  assign lane_cpl_hit = decode(
      cpl_read.valid, cpl_read.token[TAG_W-1:0]
  ) | decode(
      cpl_write.valid, cpl_write.token[TAG_W-1:0]
  );
  assign cpl_hit = claim_hit | lane_cpl_hit | decode(cpl_head.valid, cpl_head.token[TAG_W-1:0]);
  assign leave_hit = decode(tx.discard, tx_req_tag) | claim_hit | late_hit | drain_hit;
  assign ret_hit = decode(ret_valid, ret_tag);

  // Shadow of each tag
  //
  // on_link: allocated and not yet discarded, claimed, late or drain released
  // sent: granted to the link in this allocation
  // done: completed in this allocation (every tag counts as done after reset)
  // returning: allocated and its return not yet done on AXI
  // quarantined: aborted after it was sent and still on the link
  // listed: in the free list, counting the release set, FIFO and reset counter
  logic [NUM_TAGS-1:0]            on_link_q;
  logic [NUM_TAGS-1:0]            sent_q;
  logic [NUM_TAGS-1:0]            done_q;
  logic [NUM_TAGS-1:0]            returning_q;
  logic [NUM_TAGS-1:0]            quarantined_q;
  logic [NUM_TAGS-1:0]            listed_q;
  logic [NUM_TAGS-1:0]            write_q;
  logic [NUM_TAGS-1:0][GEN_W-1:0] gen_q;
  logic [NUM_TAGS-1:0][AGE_W-1:0] age_q;
  logic [NUM_TAGS-1:0]            release_hit;

  always_comb begin
    release_hit = '0;
    for (int port = 0; port < u_ort.NUM_RELEASE; port++) begin
      release_hit |= decode(u_ort.release_valid[port], u_ort.release_tag[port]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_q         <= '0;
      on_link_q     <= '0;
      sent_q        <= '0;
      done_q        <= '1;
      returning_q   <= '0;
      quarantined_q <= '0;
      listed_q      <= '1;
      age_q         <= '0;
    end else begin
      on_link_q <= (on_link_q & ~leave_hit) | alloc_hit;
      sent_q <= (sent_q | grant_hit) & ~alloc_hit;
      done_q <= (done_q | cpl_hit) & ~alloc_hit;
      returning_q <= (returning_q & ~ret_hit) | alloc_hit;
      quarantined_q <= (quarantined_q | (lane_cpl_hit & (sent_q | grant_hit))) &
          ~(late_hit | drain_hit);
      listed_q <= (listed_q | release_hit) & ~alloc_hit;
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (alloc_hit[tag]) begin
          age_q[tag] <= '0;
        end else if (on_link_q[tag] && !done_q[tag] && age_q[tag] <= AGE_W'(AGE_LIMIT)) begin
          age_q[tag] <= age_q[tag] + 1'b1;
        end
      end
    end
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (rst_n && alloc_hit[tag]) begin
        gen_q[tag] <= alloc.gen;
      end
      if (alloc_hit[tag]) begin
        write_q[tag] <= alloc_write;
      end
    end
  end

  logic [NUM_TAGS-1:0] in_use;
  logic [NUM_TAGS-1:0] queued;
  logic [NUM_TAGS-1:0] overdue;
  logic                rsp_current;
  logic [         1:0] lane_abort_live;
  logic [         1:0] lane_release_due;

  assign in_use = on_link_q | returning_q;
  assign queued = on_link_q & ~sent_q;
  assign rsp_current = cfg.session_valid && evt_session == cfg.session && evt_gen == gen_q[evt_tag];

  logic [NUM_TAGS-1:0] age_below_limit;

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_age
    assign age_below_limit[tag] = age_q[tag] < AGE_W'(AGE_LIMIT);
    assign overdue[tag] = on_link_q[tag] && !done_q[tag] && age_q[tag] == AGE_W'(AGE_LIMIT);
  end

  assign lane_abort_live[0] = lane_valid[0] && lane_kind[0] != RELEASE_DRAIN &&
      on_link_q[lane_tag[0]] && !done_q[lane_tag[0]];
  assign lane_abort_live[1] = lane_valid[1] && lane_kind[1] != RELEASE_DRAIN &&
      on_link_q[lane_tag[1]] && !done_q[lane_tag[1]];
  assign lane_release_due[0] = lane_valid[0] && lane_kind[0] == RELEASE_DRAIN &&
      quarantined_q[lane_tag[0]] && !late_hit[lane_tag[0]];
  assign lane_release_due[1] = lane_valid[1] && lane_kind[1] == RELEASE_DRAIN &&
      quarantined_q[lane_tag[1]] && !late_hit[lane_tag[1]] &&
      !(lane_drain[0] && lane_tag[0] == lane_tag[1]);

  // Interface rules of the neighbours
  //
  // Ingress allocates the free-list head and presents only queued tags to the table. The
  // timer sends legal kinds. The reorder buffer returns a tag once, in a cycle after its
  // completion. The matcher, the session and req_send are left free.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (!alloc_valid || alloc.free_valid);
    assume (!tx_req_valid || queued[tx_req_tag]);
    assume (!lane_valid[0] || lane_kind[0] != abort_kind_e'(2'd3));
    assume (!lane_valid[1] || lane_kind[1] != abort_kind_e'(2'd3));
    assume (!ret_valid || (returning_q[ret_tag] && done_q[ret_tag]));
`ifdef ATL_FORMAL_PROGRESS
    // The timer aborts every request that is still open AGE_LIMIT cycles after allocation
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (overdue[tag]) begin
        assume (lane_valid[write_q[tag]] && lane_tag[write_q[tag]] == TAG_W'(tag) &&
                lane_kind[write_q[tag]] == ABORT_TIMEOUT);
      end
    end
`endif
  end

  // Table state expected from the shadow
  link_state_e [NUM_TAGS-1:0] link_expected;

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_expected
    assign link_expected[tag] = !on_link_q[tag] ? LINK_FREE :
        !sent_q[tag] ? (done_q[tag] ? LINK_ABORTED_UNSENT : LINK_PENDING) :
        !done_q[tag] ? LINK_OUTSTANDING : LINK_QUARANTINED;
  end

  // Free-list contents: release set, the tags the reset counter has not handed out yet,
  // the FIFO (RAM words between the pointers, the read in flight and the output stage)
  // and the head register
  localparam int unsigned FIFO_CNT_W = $clog2(NUM_TAGS + 3);

  logic [  NUM_TAGS-1:0][TAG_W-1:0] ram_word;
  logic [  NUM_TAGS-1:0]            in_counter;
  logic [  NUM_TAGS-1:0]            in_fifo;
  logic [FIFO_CNT_W-1:0]            ram_count;
  logic [     TAG_W-1:0]            rd_ptr;
  logic [     TAG_W-1:0]            wr_ptr;

  assign ram_count = u_ort.u_free.u_fifo.ram_count;
  assign rd_ptr = u_ort.u_free.u_fifo.rd_ptr;
  assign wr_ptr = u_ort.u_free.u_fifo.wr_ptr;

  for (genvar word = 0; word < NUM_TAGS; word++) begin : g_word
    assign ram_word[word] = u_ort.u_free.u_fifo.u_ram.g_flops.mem[word];
  end

  always_comb begin
    in_fifo = '0;
    for (int slot = 0; slot < NUM_TAGS; slot++) begin
      if (FIFO_CNT_W'(slot) < ram_count) begin
        in_fifo |= decode(1'b1, ram_word[TAG_W'(rd_ptr+TAG_W'(slot))]);
      end
    end
    in_fifo |= decode(u_ort.u_free.u_fifo.u_stage.rd_pending, u_ort.u_free.u_fifo.ram_rd_data);
    in_fifo |= decode(u_ort.u_free.u_fifo.u_stage.stage_valid[0], u_ort.u_free.u_fifo.u_stage.stage_data[0]);
    in_fifo |= decode(u_ort.u_free.u_fifo.u_stage.stage_valid[1], u_ort.u_free.u_fifo.u_stage.stage_data[1]);
    in_fifo |= decode(u_ort.u_free.head_valid, u_ort.u_free.head_tag);
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      in_counter[tag] = (TAG_W + 1)'(tag) >= u_ort.u_free.init_count_q;
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && started_q) begin
      // No tag reuse
      a_alloc_unused : assert (!alloc_valid || !in_use[alloc.tag]);
      a_alloc_done : assert (!alloc_valid || done_q[alloc.tag]);
      a_head_listed : assert (!alloc.free_valid || listed_q[alloc.free_tag]);
      a_listed_unused : assert ((listed_q & in_use) == '0);
      a_release_once : assert ((release_hit & listed_q) == '0);
      a_release_distinct : assert ($countones(release_hit) == $countones(u_ort.release_valid));
      a_free_count :
      assert (32'(tags_free) + $countones(u_ort.u_free.pending_q) == $countones(listed_q));

      // Exactly-once completion
      a_cpl_link_token :
      assert ((!cpl_read.valid || cpl_read.token < TOKEN_W'(NUM_TAGS)) &&
                                 (!cpl_write.valid || cpl_write.token < TOKEN_W'(NUM_TAGS)) &&
                                 (!cpl_head.valid || cpl_head.token < TOKEN_W'(NUM_TAGS)));
      a_cpl_distinct : assert ($countones(cpl_hit) == $countones(cpl_valid));
      a_cpl_once : assert ((cpl_hit & ~(on_link_q & ~done_q)) == '0);
      a_leave_done : assert ((leave_hit & ~(done_q | cpl_hit)) == '0);
      a_live : assert (tagstate.live == (on_link_q & ~done_q));

      // Generations
      a_alloc_gen : assert (!alloc_valid || alloc.gen == gen_q[alloc.tag] + 1'b1);
      a_claim_current :
      assert (!claim || (rsp_current && evt_src_match && evt_fits &&
                                           sent_q[evt_tag] && !quarantined_q[evt_tag]));
      a_late_current : assert (!late || (rsp_current && evt_src_match && quarantined_q[evt_tag]));

      // Quarantine entry and exit
      a_quarantine : assert (tagstate.quarantined == quarantined_q);

      // Progress in the cycle an event arrives
      a_claim_taken :
      assert (!(evt_valid && rsp_current && evt_src_match && evt_fits &&
                                on_link_q[evt_tag] && sent_q[evt_tag] && !done_q[evt_tag]) || claim);
      a_late_taken :
      assert (!(evt_valid && rsp_current && evt_src_match && quarantined_q[evt_tag]) || late);
      a_abort_taken :
      assert ((((lane_abort_live[0] ? decode(
          1'b1, lane_tag[0]
      ) : '0) | (lane_abort_live[1] ? decode(
          1'b1, lane_tag[1]
      ) : '0)) & ~cpl_hit) == '0);
      a_head_abort_taken :
      assert (!(tx_req_valid && tx_req_abort && !done_q[tx_req_tag]) || cpl_hit[tx_req_tag]);
      a_tx_grant :
      assert (tx.grant == (tx_req_valid && tx_req_send && !tx_req_abort && !done_q[tx_req_tag]));
      a_tx_discard : assert (tx.discard == (tx_req_valid && (tx_req_abort || done_q[tx_req_tag])));
      a_release_taken : assert ((lane_release_due & ~lane_drain) == '0);

      // Invariants that make the proof inductive
      l_idle_done : assert ((~in_use & ~done_q) == '0);
      l_quarantine_shadow : assert ((quarantined_q & ~(on_link_q & sent_q & done_q)) == '0);
      l_link : assert (u_ort.link_q == link_expected);
      l_gen : assert (u_ort.gen_q == gen_q);
      l_return : assert (u_ort.ret_busy_q == returning_q);
      l_quarantine_count : assert (32'(tags_quarantined) == $countones(quarantined_q));
      l_init_count : assert (u_ort.u_free.init_count_q <= (TAG_W + 1)'(NUM_TAGS));
      l_init_flag :
      assert (u_ort.u_free.init_active == (u_ort.u_free.init_count_q != (TAG_W + 1)'(NUM_TAGS)));
      l_ram_count :
      assert (ram_count <= FIFO_CNT_W'(NUM_TAGS) && wr_ptr == TAG_W'(rd_ptr + TAG_W'(ram_count)));
      l_stage : assert (u_ort.u_free.u_fifo.u_stage.stage_valid[0] || !u_ort.u_free.u_fifo.u_stage.stage_valid[1]);
      l_stage_room :
      assert ($countones(
          u_ort.u_free.u_fifo.u_stage.stage_valid
      ) + 32'(u_ort.u_free.u_fifo.u_stage.rd_pending) <= 2);
      l_free_parts :
      assert (32'(NUM_TAGS) - 32'(u_ort.u_free.init_count_q) + 32'(ram_count) + $countones(
          u_ort.u_free.u_fifo.u_stage.stage_valid
      ) + 32'(u_ort.u_free.u_fifo.u_stage.rd_pending) + 32'(u_ort.u_free.head_valid) + $countones(
          u_ort.u_free.pending_q
      ) == $countones(
          listed_q
      ));
      l_listed : assert (listed_q == (u_ort.u_free.pending_q | in_counter | in_fifo));

`ifdef ATL_FORMAL_PROGRESS
      // Progress within a bound
      l_age :
      assert ((on_link_q & ~done_q & ~overdue) == (on_link_q & ~done_q & ~overdue &
                      age_below_limit));
      a_bounded : assert ((overdue & ~cpl_hit) == '0);
`endif
    end
  end

endmodule

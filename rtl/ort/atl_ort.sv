// Outstanding-request table. Every change of tag state happens here, and each
// event is judged against the state of the tag in the cycle it is applied: TX
// and response events first, then abort lane 0 and lane 1 on what those left.
// Context is kept in a RAM that the matcher reads, and a tag goes back to the
// free list once its link state is FREE and its return is done.
module atl_ort #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    /* verilator lint_off UNUSEDPARAM */
    // The context struct fixes the ID width; kept so every unit takes the same parameters
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    parameter int unsigned LOG_WAIT_LIMIT = 16
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Shared configuration struct, only the session fields are used here
    input  atl_pkg::atl_cfg_t                           cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           atl_alloc_if.ort                             alloc,
           atl_tx_if.ort                                tx,
           atl_rsp_if.ort                               rsp,
           atl_abort_if.ort                             abort_read,
           atl_abort_if.ort                             abort_write,
           atl_ret_if.ort                               ret,
           atl_cpl_if.source                            cpl_read,
           atl_cpl_if.source                            cpl_write,
           atl_cpl_if.source                            cpl_head,
           atl_strike_if.ort                            strike,
           atl_log_if.source                            log,
           atl_tagstate_if.ort                          tagstate,
    output atl_pkg::atl_evt_t                           evt,
    output logic               [                   1:0] log_lost,
    output logic               [$clog2(NUM_TAGS+1)-1:0] tags_free,
    output logic               [$clog2(NUM_TAGS+1)-1:0] tags_quarantined
);

  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned TOKEN_W = TAG_W + 1;
  localparam int unsigned DEST_W = $clog2(NUM_DEST);
  localparam int unsigned CTX_W = $bits(atl_pkg::atl_ctx_t);
  localparam int unsigned NUM_RELEASE = 5;

  function automatic atl_pkg::err_code_e abort_code(
      input atl_pkg::link_state_e state, input atl_pkg::abort_kind_e kind, input logic write);
    if (state == atl_pkg::LINK_PENDING) begin
      abort_code = atl_pkg::ERR_NOT_SENT;
    end else if (kind == atl_pkg::ABORT_TIMEOUT) begin
      abort_code = write ? atl_pkg::ERR_WRITE_UNKNOWN : atl_pkg::ERR_READ_TIMEOUT;
    end else begin
      abort_code = write ? atl_pkg::ERR_DEST_ABORT_WRITE_UNKNOWN : atl_pkg::ERR_DEST_ABORT_READ;
    end
  endfunction

  // Tag state
  atl_pkg::link_state_e [NUM_TAGS-1:0]                     link_q;
  logic                 [NUM_TAGS-1:0][atl_pkg::GEN_W-1:0] gen_q;
  logic                 [NUM_TAGS-1:0]                     ret_busy_q;
  logic                 [NUM_TAGS-1:0]                     link_we;
  atl_pkg::link_state_e [NUM_TAGS-1:0]                     link_d;
  logic                 [NUM_TAGS-1:0]                     gen_we;
  logic                 [NUM_TAGS-1:0]                     ret_set;
  logic                 [NUM_TAGS-1:0]                     ret_clear;

  atl_ort_state #(
      .NUM_TAGS(NUM_TAGS)
  ) u_state (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_we   (link_we),
      .link_d    (link_d),
      .gen_we    (gen_we),
      .gen_d     (alloc.gen),
      .ret_set   (ret_set),
      .ret_clear (ret_clear),
      .link_q    (link_q),
      .gen_q     (gen_q),
      .ret_busy_q(ret_busy_q)
  );

  // Return done
  logic ret_hit_busy;

  assign ret_hit_busy = ret.valid && ret_busy_q[ret.tag];

  function automatic logic return_idle_after(
      input logic [TAG_W-1:0] tag, input logic [NUM_TAGS-1:0] busy, input logic done_valid,
      input logic [TAG_W-1:0] done_tag);
    return !busy[tag] || (done_valid && done_tag == tag);
  endfunction

  // Send, discard and head abort
  atl_pkg::link_state_e tx_state;
  logic                 tx_grant;
  logic                 tx_head_abort;
  logic                 tx_discard;
  logic                 tx_changed;
  atl_pkg::link_state_e tx_new;

  assign tx_state = link_q[tx.req_tag];
  assign tx_grant = tx.req_valid && tx.req_send && !tx.req_abort &&
      (tx_state == atl_pkg::LINK_PENDING);
  assign tx_head_abort = tx.req_valid && tx.req_abort && (tx_state == atl_pkg::LINK_PENDING);
  assign tx_discard = tx.req_valid && (tx_state == atl_pkg::LINK_ABORTED_UNSENT || tx_head_abort);
  assign tx_changed = tx_grant || tx_discard;
  assign tx_new = tx_grant ? atl_pkg::LINK_OUTSTANDING : atl_pkg::LINK_FREE;

  assign tx.grant = tx_grant;
  assign tx.discard = tx_discard;

  // Response verdict
  atl_pkg::link_state_e rsp_state;
  logic                 rsp_current;
  logic                 rsp_frees;
  atl_pkg::verdict_e    verdict;

  assign rsp_state = link_q[rsp.evt_tag];
  assign rsp_current = cfg.session_valid && (rsp.evt_session == cfg.session) &&
      (rsp.evt_gen == gen_q[rsp.evt_tag]);

  always_comb begin
    if (!rsp_current) begin
      verdict = atl_pkg::VERDICT_STALE;
    end else begin
      unique case (rsp_state)
        atl_pkg::LINK_OUTSTANDING: begin
          verdict = (rsp.evt_fits && rsp.evt_src_match) ? atl_pkg::VERDICT_CLAIM : atl_pkg::VERDICT_MALFORMED;
        end
        atl_pkg::LINK_QUARANTINED: begin
          verdict = rsp.evt_src_match ? atl_pkg::VERDICT_LATE : atl_pkg::VERDICT_MALFORMED;
        end
        default: begin
          verdict = atl_pkg::VERDICT_DUPLICATE;
        end
      endcase
    end
  end

  assign rsp.verdict = verdict;
  assign rsp_frees = rsp.evt_valid && (verdict == atl_pkg::VERDICT_CLAIM || verdict == atl_pkg::VERDICT_LATE);

  // Abort lanes, lane 0 reads and lane 1 writes
  logic                 [1:0]             lane_valid;
  logic                 [1:0][ TAG_W-1:0] lane_tag;
  atl_pkg::abort_kind_e [1:0]             lane_kind;
  logic                 [1:0]             lane_write;
  logic                 [1:0][DEST_W-1:0] lane_dest;
  atl_pkg::link_state_e [1:0]             lane_state;
  logic                 [1:0]             lane_abort;
  logic                 [1:0]             lane_release;
  logic                 [1:0]             lane_accept;
  atl_pkg::link_state_e [1:0]             lane_new;
  atl_pkg::err_code_e   [1:0]             lane_code;

  assign lane_valid = {abort_write.valid, abort_read.valid};
  assign lane_tag   = {abort_write.tag, abort_read.tag};
  assign lane_kind  = {abort_write.kind, abort_read.kind};
  assign lane_write = {abort_write.write, abort_read.write};
  assign lane_dest  = {abort_write.dest, abort_read.dest};

  // A lane sees the result of the events ordered before it in this cycle
  for (genvar lane = 0; lane < 2; lane++) begin : g_judge
    always_comb begin
      lane_state[lane] = link_q[lane_tag[lane]];
      if (tx_changed && tx.req_tag == lane_tag[lane]) begin
        lane_state[lane] = tx_new;
      end
      if (rsp_frees && rsp.evt_tag == lane_tag[lane]) begin
        lane_state[lane] = atl_pkg::LINK_FREE;
      end
      if (lane == 1) begin
        if (lane_accept[0] && lane_tag[0] == lane_tag[1]) begin
          lane_state[lane] = lane_new[0];
        end
      end
    end

    assign lane_abort[lane] = lane_valid[lane] && (lane_kind[lane] != atl_pkg::RELEASE_DRAIN) &&
        (lane_state[lane] == atl_pkg::LINK_PENDING ||
         lane_state[lane] == atl_pkg::LINK_OUTSTANDING);
    assign lane_release[lane] = lane_valid[lane] && (lane_kind[lane] == atl_pkg::RELEASE_DRAIN) &&
        (lane_state[lane] == atl_pkg::LINK_QUARANTINED);
    assign lane_accept[lane] = lane_abort[lane] || lane_release[lane];
    assign lane_new[lane] = lane_release[lane] ? atl_pkg::LINK_FREE :
        (lane_state[lane] == atl_pkg::LINK_PENDING) ? atl_pkg::LINK_ABORTED_UNSENT :
        atl_pkg::LINK_QUARANTINED;
    assign lane_code[lane] = abort_code(lane_state[lane], lane_kind[lane], lane_write[lane]);
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The lanes carry the length for the timer's own use; the table does not need it
  logic unused_lane_len;
  assign unused_lane_len = ^{abort_read.len, abort_write.len};
  /* verilator lint_on UNUSEDSIGNAL */

  assign abort_read.accepted = lane_accept[0];
  assign abort_write.accepted = lane_accept[1];

  // Per-tag writes, the last event in the order above wins
  logic [NUM_TAGS-1:0] hit_alloc;
  logic [NUM_TAGS-1:0] hit_tx;
  logic [NUM_TAGS-1:0] hit_rsp;
  logic [NUM_TAGS-1:0] hit_lane0;
  logic [NUM_TAGS-1:0] hit_lane1;

  // Decoders gate on valid first, so an unknown tag of an idle port decodes to nothing
  function automatic logic [NUM_TAGS-1:0] decode(input logic valid, input logic [TAG_W-1:0] tag);
    return valid ? (NUM_TAGS'(1) << tag) : '0;
  endfunction

  assign hit_alloc = decode(alloc.valid, alloc.tag);
  assign hit_tx    = decode(tx_changed, tx.req_tag);
  assign hit_rsp   = decode(rsp_frees, rsp.evt_tag);
  assign hit_lane0 = decode(lane_accept[0], lane_tag[0]);
  assign hit_lane1 = decode(lane_accept[1], lane_tag[1]);

  always_comb begin
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (hit_lane1[tag]) begin
        link_d[tag] = lane_new[1];
      end else if (hit_lane0[tag]) begin
        link_d[tag] = lane_new[0];
      end else if (hit_rsp[tag]) begin
        link_d[tag] = atl_pkg::LINK_FREE;
      end else if (hit_tx[tag]) begin
        link_d[tag] = tx_new;
      end else begin
        link_d[tag] = atl_pkg::LINK_PENDING;
      end
    end
  end

  assign link_we   = hit_alloc | hit_tx | hit_rsp | hit_lane0 | hit_lane1;
  assign gen_we    = hit_alloc;
  assign ret_set   = hit_alloc;
  assign ret_clear = decode(ret.valid, ret.tag);

  // Releases, one per tag: the event that frees the link pushes if the return is idle by
  // then, and return done pushes only for a tag whose link was already FREE
  logic [NUM_RELEASE-1:0]            release_valid;
  logic [NUM_RELEASE-1:0][TAG_W-1:0] release_tag;

  assign release_valid[0] = tx_discard && return_idle_after(
      tx.req_tag, ret_busy_q, ret.valid, ret.tag
  );
  assign release_valid[1] = rsp_frees && return_idle_after(
      rsp.evt_tag, ret_busy_q, ret.valid, ret.tag
  );
  assign release_valid[2] = lane_release[0] && return_idle_after(
      lane_tag[0], ret_busy_q, ret.valid, ret.tag
  );
  assign release_valid[3] = lane_release[1] && return_idle_after(
      lane_tag[1], ret_busy_q, ret.valid, ret.tag
  );
  assign release_valid[4] = ret_hit_busy && (link_q[ret.tag] == atl_pkg::LINK_FREE);

  assign release_tag[0] = tx.req_tag;
  assign release_tag[1] = rsp.evt_tag;
  assign release_tag[2] = lane_tag[0];
  assign release_tag[3] = lane_tag[1];
  assign release_tag[4] = ret.tag;

  // Free list
  logic             free_head_valid;
  logic [TAG_W-1:0] free_head_tag;
  logic             release_busy;
  logic             push_valid;
  logic             push_ready;
  logic [TAG_W-1:0] push_tag;
  logic             log_free_blocked;
  logic [TAG_W-1:0] log_tag;

  atl_ort_free #(
      .NUM_TAGS   (NUM_TAGS),
      .NUM_RELEASE(NUM_RELEASE)
  ) u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .release_valid(release_valid),
      .release_tag  (release_tag),
      .head_valid   (free_head_valid),
      .head_tag     (free_head_tag),
      .pop          (alloc.valid),
      .release_busy (release_busy),
      .push_valid   (push_valid),
      .push_ready   (push_ready),
      .push_tag     (push_tag),
      .free_count   (tags_free)
  );

  // No allocation while a tag whose log record still needs its context is in
  // the free list, so that the allocation cannot overwrite that context
  assign alloc.free_valid = free_head_valid && !log_free_blocked;
  assign alloc.free_tag   = free_head_tag;
  assign alloc.free_gen   = gen_q[free_head_tag] + 1'b1;

  // Context RAM
  atl_pkg::atl_ctx_t             ctx_wr;
  logic                          log_read_en;
  logic              [TAG_W-1:0] ctx_rd_tag;
  logic              [CTX_W-1:0] ctx_rd_bits;

  assign ctx_wr.id     = atl_pkg::AXI_ID_W'(alloc.id);
  assign ctx_wr.write  = alloc.write;
  assign ctx_wr.len    = alloc.len;
  assign ctx_wr.dest   = atl_pkg::DEST_W'(alloc.dest);
  assign ctx_wr.tclass = alloc.tclass;
  assign ctx_wr.prot   = alloc.prot;
  assign ctx_wr.addr   = alloc.addr;

  assign ctx_rd_tag    = rsp.ctx_rd_en ? rsp.ctx_rd_tag : log_tag;

  atl_ram_1r1w #(
      .WORDS(NUM_TAGS),
      .WIDTH(CTX_W)
  ) u_ctx (
      .clk    (clk),
      .rd_en  (rsp.ctx_rd_en || log_read_en),
      .rd_addr(ctx_rd_tag),
      .rd_data(ctx_rd_bits),
      .wr_en  (alloc.valid),
      .wr_addr(alloc.tag),
      .wr_data(ctx_wr),
      .wr_mask({CTX_W{1'b1}})
  );

  assign rsp.ctx_rd_data           = atl_pkg::atl_ctx_t'(ctx_rd_bits);

  // Completions of successful aborts
  assign cpl_read.valid            = lane_abort[0];
  assign cpl_read.token            = TOKEN_W'(lane_tag[0]);
  assign cpl_read.code             = lane_code[0];
  assign cpl_read.priority_return  = 1'b1;

  assign cpl_write.valid           = lane_abort[1];
  assign cpl_write.token           = TOKEN_W'(lane_tag[1]);
  assign cpl_write.code            = lane_code[1];
  assign cpl_write.priority_return = 1'b1;

  assign cpl_head.valid            = tx_head_abort;
  assign cpl_head.token            = TOKEN_W'(tx.req_tag);
  assign cpl_head.code             = atl_pkg::ERR_NOT_SENT;
  assign cpl_head.priority_return  = 1'b1;

  // Strikes and log records of timeout aborts
  logic [1:0] lane_timeout;
  logic [1:0] lane_strike;
  logic [1:0][atl_pkg::GEN_W-1:0] lane_gen;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assign lane_timeout[lane] = lane_abort[lane] && (lane_kind[lane] == atl_pkg::ABORT_TIMEOUT);
    assign lane_strike[lane]  = lane_timeout[lane] && (lane_state[lane] == atl_pkg::LINK_OUTSTANDING);
    assign lane_gen[lane] = gen_q[lane_tag[lane]];
  end

  assign strike.strike_valid = lane_strike;
  assign strike.strike_dest  = lane_dest;

  atl_ort_log #(
      .NUM_TAGS  (NUM_TAGS),
      .NUM_DEST  (NUM_DEST),
      .WAIT_LIMIT(LOG_WAIT_LIMIT)
  ) u_log (
      .clk          (clk),
      .rst_n        (rst_n),
      .capture_valid(lane_timeout),
      .capture_code (lane_code),
      .capture_tag  (lane_tag),
      .capture_gen  (lane_gen),
      .capture_dest (lane_dest),
      .port_busy    (rsp.ctx_rd_en),
      .steal        (rsp.ctx_steal),
      .read_en      (log_read_en),
      .read_tag     (log_tag),
      .read_data    (atl_pkg::atl_ctx_t'(ctx_rd_bits)),
      .push_valid   (push_valid && push_ready),
      .push_tag     (push_tag),
      .free_blocked (log_free_blocked),
      .lost         (log_lost),
      .log          (log)
  );

  // Tag state vectors
  logic [NUM_TAGS-1:0] tag_busy;

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_vec
    assign tagstate.live[tag] = (link_q[tag] == atl_pkg::LINK_PENDING) ||
        (link_q[tag] == atl_pkg::LINK_OUTSTANDING);
    assign tagstate.quarantined[tag] = (link_q[tag] == atl_pkg::LINK_QUARANTINED);
    assign tag_busy[tag] = (link_q[tag] != atl_pkg::LINK_FREE) || ret_busy_q[tag];
  end

  assign tagstate.any_live        = |tagstate.live;
  assign tagstate.any_quarantined = |tagstate.quarantined;
  assign tagstate.any_busy        = (|tag_busy) || release_busy;
  assign alloc.all_quarantined    = &tagstate.quarantined;

  // Quarantine count, kept from the events that enter and leave the state
  localparam int unsigned COUNT_W = $clog2(NUM_TAGS + 1);

  logic [1:0] quarantine_enter;
  logic [2:0] quarantine_leave;
  logic [COUNT_W-1:0] quarantined_count_q;

  for (genvar lane = 0; lane < 2; lane++) begin : g_enter
    assign quarantine_enter[lane] = lane_abort[lane] &&
        (lane_state[lane] == atl_pkg::LINK_OUTSTANDING);
  end

  assign quarantine_leave = {lane_release, rsp.evt_valid && (verdict == atl_pkg::VERDICT_LATE)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quarantined_count_q <= '0;
    end else if ((|quarantine_enter) || (|quarantine_leave)) begin
      quarantined_count_q <= quarantined_count_q + COUNT_W'(quarantine_enter[0]) +
          COUNT_W'(quarantine_enter[1]) - COUNT_W'(quarantine_leave[0]) -
          COUNT_W'(quarantine_leave[1]) - COUNT_W'(quarantine_leave[2]);
    end
  end

  assign tags_quarantined = quarantined_count_q;

  // Events
  always_comb begin
    evt = '0;
    for (int lane = 0; lane < 2; lane++) begin
      evt.timeout_abort[lane] = lane_timeout[lane];
      evt.dest_abort[lane]    = lane_abort[lane] && (lane_kind[lane] == atl_pkg::ABORT_DEST);
      evt.not_sent[lane]      = lane_abort[lane] && (lane_state[lane] == atl_pkg::LINK_PENDING);
    end
    evt.not_sent[2] = tx_head_abort;
  end

endmodule

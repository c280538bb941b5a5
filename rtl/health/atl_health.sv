// Destination health manager. We keep each destination's state, strike count
// and walk flags in clock-gated flop banks and apply strikes, clears, software
// commands and drain events in one update stage per cycle, and the four lookup
// ports answer from flops that already hold the result of that update. Failures
// are queued as per-destination flags and reported one per cycle as an abort
// walk, a log record and an event. Drains run in four slots, each with a marker,
// a timeout and a release walk that must finish before the destination is
// healthy again.
module atl_health #(
    parameter  int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    parameter  int unsigned BANK_W   = 32,
    localparam int unsigned DEST_W   = $clog2(NUM_DEST)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  atl_pkg::atl_cfg_t    cfg,
           atl_strike_if.health  strike,
           atl_hcmd_if.health    hcmd,
           atl_hlookup_if.health lookup0,
           atl_hlookup_if.health lookup1,
           atl_hlookup_if.health lookup2,
           atl_hlookup_if.health lookup3,
           atl_walk_if.health    walk,
           atl_drain_if.health   drain,
           atl_tick_if.client    timebase,
           atl_log_if.source     log,
           atl_pwr_if.health     pwr,
    output atl_pkg::atl_evt_t    evt,
    output logic                 drain_dropped
);

  import atl_pkg::*;

  localparam int unsigned NUM_BANKS = NUM_DEST / BANK_W;
  localparam int unsigned DRAIN_IDX_W = $clog2(NUM_DRAINS);
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned SUSPECT_BACKLOG_W = DEST_W + 1;
  localparam int unsigned NUM_LOOKUPS = 4;
  localparam logic [STRIKE_W-1:0] STRIKE_MAX = '1;

  typedef enum logic [2:0] {
    DRAIN_FREE     = 3'd0,
    DRAIN_MARKER   = 3'd1,
    DRAIN_WAIT     = 3'd2,
    DRAIN_WALK_REQ = 3'd3,
    DRAIN_WALK     = 3'd4,
    DRAIN_RELEASED = 3'd5,
    DRAIN_EXPIRED  = 3'd6
  } drain_phase_e;

  // Destination records
  dest_state_e [NUM_DEST-1:0]               dest_state;
  logic        [NUM_DEST-1:0][STRIKE_W-1:0] dest_strikes;
  logic        [NUM_DEST-1:0]               walk_busy;
  logic        [NUM_DEST-1:0]               fail_pending;

  // Registered strike and clear inputs
  logic        [         1:0]               strike_valid_q;
  logic        [         1:0][  DEST_W-1:0] strike_dest_q;
  logic                                     clear_valid_q;
  logic        [  DEST_W-1:0]               clear_dest_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strike_valid_q <= '0;
      clear_valid_q  <= 1'b0;
    end else if ((|strike.strike_valid) || (|strike_valid_q) || strike.clear_valid ||
                 clear_valid_q) begin
      strike_valid_q <= strike.strike_valid;
      clear_valid_q  <= strike.clear_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (strike.strike_valid[0]) begin
      strike_dest_q[0] <= strike.strike_dest[0];
    end
    if (strike.strike_valid[1]) begin
      strike_dest_q[1] <= strike.strike_dest[1];
    end
    if (strike.clear_valid) begin
      clear_dest_q <= strike.clear_dest;
    end
  end

  // Drain slots
  drain_phase_e [ NUM_DRAINS-1:0]              drain_phase;
  logic         [ NUM_DRAINS-1:0][ DEST_W-1:0] drain_dest;
  logic         [ NUM_DRAINS-1:0][TIMER_W-1:0] drain_ticks;
  logic                                        drain_free_any;
  logic         [DRAIN_IDX_W-1:0]              drain_free_idx;
  logic                                        event_slot_any;
  logic         [DRAIN_IDX_W-1:0]              event_slot;
  logic                                        release_req_any;
  logic         [DRAIN_IDX_W-1:0]              release_req_slot;

  always_comb begin
    drain_free_any   = 1'b0;
    drain_free_idx   = '0;
    event_slot_any   = 1'b0;
    event_slot       = '0;
    release_req_any  = 1'b0;
    release_req_slot = '0;
    for (int s = NUM_DRAINS - 1; s >= 0; s--) begin
      if (drain_phase[s] == DRAIN_FREE) begin
        drain_free_any = 1'b1;
        drain_free_idx = DRAIN_IDX_W'(s);
      end
      if ((drain_phase[s] == DRAIN_RELEASED) || (drain_phase[s] == DRAIN_EXPIRED)) begin
        event_slot_any = 1'b1;
        event_slot     = DRAIN_IDX_W'(s);
      end
      if (drain_phase[s] == DRAIN_WALK_REQ) begin
        release_req_any  = 1'b1;
        release_req_slot = DRAIN_IDX_W'(s);
      end
    end
  end

  // Software command, checked against the current record
  dest_state_e cmd_state;
  logic        cmd_accept;

  assign cmd_state = dest_state[hcmd.cmd_dest];

  always_comb begin
    cmd_accept = 1'b0;
    unique case (hcmd.cmd_kind)
      HCMD_FORCE_FAIL, HCMD_CLEAR:
      cmd_accept = (cmd_state == DEST_HEALTHY) || (cmd_state == DEST_SUSPECT);
      HCMD_START_DRAIN:
      cmd_accept = (cmd_state == DEST_FAILED) && !walk_busy[hcmd.cmd_dest] && drain_free_any;
      default: cmd_accept = 1'b0;
    endcase
  end

  // Control port: one command or one drain slot event per cycle, commands first
  logic                     ctrl_apply;
  logic        [DEST_W-1:0] ctrl_dest;
  dest_state_e              ctrl_state;
  logic                     ctrl_zero_strikes;
  logic                     cmd_apply;
  logic                     drain_start;
  logic                     slot_event_apply;
  logic                     slot_expired_apply;
  logic                     slot_released_apply;

  assign cmd_apply           = hcmd.cmd_valid & cmd_accept;
  assign drain_start         = cmd_apply & (hcmd.cmd_kind == HCMD_START_DRAIN);
  assign slot_event_apply    = event_slot_any & !hcmd.cmd_valid;
  assign slot_expired_apply  = slot_event_apply & (drain_phase[event_slot] == DRAIN_EXPIRED);
  assign slot_released_apply = slot_event_apply & (drain_phase[event_slot] == DRAIN_RELEASED);
  assign ctrl_apply          = cmd_apply | slot_event_apply;

  always_comb begin
    ctrl_dest         = hcmd.cmd_dest;
    ctrl_state        = cmd_state;
    ctrl_zero_strikes = 1'b0;
    if (hcmd.cmd_valid) begin
      unique case (hcmd.cmd_kind)
        HCMD_FORCE_FAIL:  ctrl_state = DEST_FAILED;
        HCMD_START_DRAIN: ctrl_state = DEST_DRAINING;
        default: begin
          ctrl_state        = DEST_HEALTHY;
          ctrl_zero_strikes = 1'b1;
        end
      endcase
    end else begin
      ctrl_dest = drain_dest[event_slot];
      if (drain_phase[event_slot] == DRAIN_RELEASED) begin
        ctrl_state        = DEST_HEALTHY;
        ctrl_zero_strikes = 1'b1;
      end else begin
        ctrl_state = DEST_FAILED;
      end
    end
  end

  // Clears, ignored where the control port writes the same destination
  logic        clear_apply;
  dest_state_e clear_old_state;

  assign clear_old_state = dest_state[clear_dest_q];
  assign clear_apply = clear_valid_q & !(ctrl_apply && (ctrl_dest == clear_dest_q)) &
                       ((dest_strikes[clear_dest_q] != '0) || (clear_old_state == DEST_SUSPECT));

  // Strikes, ignored where a clear or the control port hits the same
  // destination. Two strikes on one destination are added on port 0.
  logic                            strike_same;
  logic        [1:0]               strike_apply;
  logic        [1:0][STRIKE_W-1:0] strike_total;
  dest_state_e [1:0]               strike_state;
  logic        [1:0]               strike_fail;
  logic        [1:0]               strike_suspect;

  assign strike_same = &strike_valid_q && (strike_dest_q[0] == strike_dest_q[1]);

  for (genvar p = 0; p < 2; p++) begin : g_strike
    dest_state_e                old_state;
    logic        [STRIKE_W-1:0] old_strikes;
    logic        [  STRIKE_W:0] sum;
    logic                       blocked;
    logic                       open_state;

    assign old_state = dest_state[strike_dest_q[p]];
    assign old_strikes = dest_strikes[strike_dest_q[p]];
    assign sum         = {1'b0, old_strikes} +
                         (((p == 0) && strike_same) ? (STRIKE_W + 1)'(2) : (STRIKE_W + 1)'(1));
    assign blocked     = (clear_valid_q && (clear_dest_q == strike_dest_q[p])) ||
                         (ctrl_apply && (ctrl_dest == strike_dest_q[p])) ||
                         ((p == 1) && strike_same);
    assign open_state = (old_state == DEST_HEALTHY) || (old_state == DEST_SUSPECT);

    assign strike_apply[p] = strike_valid_q[p] & !blocked;
    assign strike_total[p] = sum[STRIKE_W] ? STRIKE_MAX : sum[STRIKE_W-1:0];

    always_comb begin
      strike_state[p]   = old_state;
      strike_fail[p]    = 1'b0;
      strike_suspect[p] = 1'b0;
      if (strike_apply[p] && open_state) begin
        if ((cfg.fail_threshold != '0) && (strike_total[p] >= cfg.fail_threshold)) begin
          strike_state[p] = DEST_FAILED;
          strike_fail[p]  = 1'b1;
        end else if ((cfg.suspect_threshold != '0) &&
                     (strike_total[p] >= cfg.suspect_threshold)) begin
          strike_state[p]   = DEST_SUSPECT;
          strike_suspect[p] = (old_state == DEST_HEALTHY);
        end
      end
    end
  end

  // Failure reports: one walk request, log record and event each
  logic              report_offer_valid;
  logic [DEST_W-1:0] report_offer;
  logic              report_take;
  logic              force_fail;

  assign force_fail  = cmd_apply & (hcmd.cmd_kind == HCMD_FORCE_FAIL);
  assign report_take = report_offer_valid & !release_req_any & !slot_expired_apply;

  atl_rr_pick #(
      .WIDTH  (NUM_DEST),
      .GROUP_W(BANK_W)
  ) u_report_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fail_pending),
      .offer_valid(report_offer_valid),
      .offer_index(report_offer)
  );

  // Walk flags
  logic              release_request;
  logic [DEST_W-1:0] release_dest;

  assign release_request = release_req_any;
  assign release_dest    = drain_dest[release_req_slot];

  // Next state of one destination
  //
  // The banks and the lookups both take their next state from here, so a
  // lookup answer is exactly what the bank holds in the next cycle.
  function automatic dest_state_e state_after(input dest_state_e old_state, input logic ctrl_hit,
                                              input logic clear_hit, input logic [1:0] strike_hit,
                                              input dest_state_e ctrl_new,
                                              input dest_state_e [1:0] strike_new);
    dest_state_e next_state;
    next_state = old_state;
    if (ctrl_hit) begin
      next_state = ctrl_new;
    end else if (clear_hit) begin
      if (old_state == DEST_SUSPECT) begin
        next_state = DEST_HEALTHY;
      end
    end else if (strike_hit[0]) begin
      next_state = strike_new[0];
    end else if (strike_hit[1]) begin
      next_state = strike_new[1];
    end
    return next_state;
  endfunction

  // Per-destination update in gated banks
  //
  // Plain gates here, as commands, strikes, clears, reports and walks all write an entry.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic        [BANK_W-1:0]               hit_ctrl;
    logic        [BANK_W-1:0]               hit_clear;
    logic        [BANK_W-1:0][         1:0] hit_strike;
    logic        [BANK_W-1:0]               hit_fail;
    logic        [BANK_W-1:0]               hit_take;
    logic        [BANK_W-1:0]               hit_busy_set;
    logic        [BANK_W-1:0]               hit_busy_clear;
    logic        [BANK_W-1:0]               hit_any;
    logic                                   bank_en;
    logic                                   bank_clk;
    dest_state_e [BANK_W-1:0]               bank_state;
    logic        [BANK_W-1:0][STRIKE_W-1:0] bank_strikes;
    logic        [BANK_W-1:0]               bank_busy;
    logic        [BANK_W-1:0]               bank_pending;

    for (genvar i = 0; i < BANK_W; i++) begin : g_hit
      localparam logic [DEST_W-1:0] D = DEST_W'(b * BANK_W + i);

      assign hit_ctrl[i] = ctrl_apply & (ctrl_dest == D);
      assign hit_clear[i] = clear_apply & (clear_dest_q == D);
      assign hit_strike[i][0] = strike_apply[0] & (strike_dest_q[0] == D);
      assign hit_strike[i][1] = strike_apply[1] & (strike_dest_q[1] == D);
      assign hit_fail[i]      = (strike_fail[0] & (strike_dest_q[0] == D)) |
                                (strike_fail[1] & (strike_dest_q[1] == D)) |
                                (force_fail & (hcmd.cmd_dest == D));
      assign hit_take[i] = report_take & (report_offer == D);
      assign hit_busy_set[i] = hit_fail[i] | (release_request & (release_dest == D));
      assign hit_busy_clear[i] = walk.done_valid & (walk.done_dest == D);
      assign hit_any[i]       = hit_ctrl[i] | hit_clear[i] | (|hit_strike[i]) | hit_take[i] |
                                hit_busy_set[i] | hit_busy_clear[i];
    end

    assign bank_en = !rst_n || (|hit_any);

    atl_clock_gate u_gate (
        .clk      (clk),
        .en       (bank_en),
        .test_en  (1'b0),
        .clk_gated(bank_clk)
    );

    for (genvar i = 0; i < BANK_W; i++) begin : g_dest
      always_ff @(posedge bank_clk) begin
        if (!rst_n) begin
          bank_state[i]   <= DEST_HEALTHY;
          bank_strikes[i] <= '0;
          bank_busy[i]    <= 1'b0;
          bank_pending[i] <= 1'b0;
        end else if (hit_any[i]) begin
          bank_state[i] <= state_after(
              bank_state[i], hit_ctrl[i], hit_clear[i], hit_strike[i], ctrl_state, strike_state
          );

          if (hit_ctrl[i]) begin
            if (ctrl_zero_strikes) begin
              bank_strikes[i] <= '0;
            end
          end else if (hit_clear[i]) begin
            bank_strikes[i] <= '0;
          end else if (hit_strike[i][0]) begin
            bank_strikes[i] <= strike_total[0];
          end else if (hit_strike[i][1]) begin
            bank_strikes[i] <= strike_total[1];
          end

          // A new walk on a destination never meets the end of its last one
          if (hit_busy_set[i]) begin
            bank_busy[i] <= 1'b1;
          end else if (hit_busy_clear[i]) begin
            bank_busy[i] <= 1'b0;
          end

          if (hit_fail[i]) begin
            bank_pending[i] <= 1'b1;
          end else if (hit_take[i]) begin
            bank_pending[i] <= 1'b0;
          end
        end
      end
    end

    assign dest_state[b*BANK_W+:BANK_W]   = bank_state;
    assign dest_strikes[b*BANK_W+:BANK_W] = bank_strikes;
    assign walk_busy[b*BANK_W+:BANK_W]    = bank_busy;
    assign fail_pending[b*BANK_W+:BANK_W] = bank_pending;
  end

  // Registered lookups
  //
  // Each answer loads the state that its destination has after this cycle's
  // update, with the bank's own hits forwarded. It loads only when it changes,
  // so a port that keeps its destination and sees no update stays still.
  logic        [NUM_LOOKUPS-1:0][DEST_W-1:0] lookup_dest;
  dest_state_e [NUM_LOOKUPS-1:0]             lookup_next;
  dest_state_e [NUM_LOOKUPS-1:0]             lookup_state_q;

  assign lookup_dest[0] = lookup0.dest;
  assign lookup_dest[1] = lookup1.dest;
  assign lookup_dest[2] = lookup2.dest;
  assign lookup_dest[3] = lookup3.dest;

  for (genvar p = 0; p < NUM_LOOKUPS; p++) begin : g_lookup
    logic       ctrl_hit;
    logic       clear_hit;
    logic [1:0] strike_hit;

    assign ctrl_hit = ctrl_apply & (ctrl_dest == lookup_dest[p]);
    assign clear_hit = clear_apply & (clear_dest_q == lookup_dest[p]);
    assign strike_hit[0] = strike_apply[0] & (strike_dest_q[0] == lookup_dest[p]);
    assign strike_hit[1] = strike_apply[1] & (strike_dest_q[1] == lookup_dest[p]);

    assign lookup_next[p] = state_after(
        dest_state[lookup_dest[p]], ctrl_hit, clear_hit, strike_hit, ctrl_state, strike_state
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lookup_state_q[p] <= DEST_HEALTHY;
      end else if (lookup_next[p] != lookup_state_q[p]) begin
        lookup_state_q[p] <= lookup_next[p];
      end
    end
  end

  assign lookup0.state = lookup_state_q[0];
  assign lookup1.state = lookup_state_q[1];
  assign lookup2.state = lookup_state_q[2];
  assign lookup3.state = lookup_state_q[3];

  // Drain marker to ingress, held stable until taken
  logic                   marker_any;
  logic [DRAIN_IDX_W-1:0] marker_first;
  logic                   marker_hold_q;
  logic [DRAIN_IDX_W-1:0] marker_slot_q;
  logic [DRAIN_IDX_W-1:0] marker_slot;
  logic                   marker_sent;

  always_comb begin
    marker_any   = 1'b0;
    marker_first = '0;
    for (int s = NUM_DRAINS - 1; s >= 0; s--) begin
      if (drain_phase[s] == DRAIN_MARKER) begin
        marker_any   = 1'b1;
        marker_first = DRAIN_IDX_W'(s);
      end
    end
  end

  assign marker_slot        = marker_hold_q ? marker_slot_q : marker_first;
  assign drain.marker_valid = marker_any;
  assign drain.marker_dest  = drain_dest[marker_slot];
  assign drain.marker_num   = MARKER_W'(marker_slot);
  assign marker_sent        = marker_any & drain.marker_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_hold_q <= 1'b0;
      marker_slot_q <= '0;
    end else if (marker_any || marker_hold_q) begin
      marker_hold_q <= marker_any & !drain.marker_ready;
      marker_slot_q <= marker_slot;
    end
  end

  // Drain slot phases
  logic [   TIMER_W-1:0] drain_limit;
  logic [NUM_DRAINS-1:0] answer_taken;

  assign drain_limit = (cfg.drain_timeout_ticks == '0) ? TIMER_W'(1) : cfg.drain_timeout_ticks;

  for (genvar s = 0; s < NUM_DRAINS; s++) begin : g_drain
    logic start_here;
    logic answer_here;
    logic expire_here;
    logic timing;

    assign start_here = drain_start & (drain_free_idx == DRAIN_IDX_W'(s));
    assign answer_here = drain.answer_valid & (drain.answer_num == MARKER_W'(s)) &
                         (drain.answer_src == NODE_W'(drain_dest[s])) &
                         cfg.session_valid & (drain.answer_session == cfg.session);
    assign timing = (drain_phase[s] == DRAIN_MARKER) || (drain_phase[s] == DRAIN_WAIT);
    assign expire_here = (drain_ticks[s] >= drain_limit);
    assign answer_taken[s] = answer_here && (drain_phase[s] == DRAIN_WAIT);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drain_phase[s] <= DRAIN_FREE;
      end else begin
        unique case (drain_phase[s])
          DRAIN_FREE: if (start_here) drain_phase[s] <= DRAIN_MARKER;
          DRAIN_MARKER:
          if (marker_sent && (marker_slot == DRAIN_IDX_W'(s))) drain_phase[s] <= DRAIN_WAIT;
          DRAIN_WAIT: begin
            // An answer in the cycle the timer runs out still counts
            if (answer_here) begin
              drain_phase[s] <= DRAIN_WALK_REQ;
            end else if (expire_here) begin
              drain_phase[s] <= DRAIN_EXPIRED;
            end
          end
          DRAIN_WALK_REQ: if (release_req_slot == DRAIN_IDX_W'(s)) drain_phase[s] <= DRAIN_WALK;
          DRAIN_WALK:
          if (walk.done_valid && (walk.done_kind == WALK_RELEASE) &&
              (walk.done_dest == drain_dest[s])) begin
            drain_phase[s] <= DRAIN_RELEASED;
          end
          DRAIN_RELEASED, DRAIN_EXPIRED:
          if (slot_event_apply && (event_slot == DRAIN_IDX_W'(s))) drain_phase[s] <= DRAIN_FREE;
          default: drain_phase[s] <= DRAIN_FREE;
        endcase
      end
    end

    // The timer stands still while lp_block is high. A marker cannot leave
    // before the link is up again, and a slow wake-up must not time it out.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drain_dest[s]  <= '0;
        drain_ticks[s] <= '0;
      end else if (start_here) begin
        drain_dest[s]  <= hcmd.cmd_dest;
        drain_ticks[s] <= '0;
      end else if (timing && timebase.tick && !pwr.lp_block && !expire_here) begin
        drain_ticks[s] <= drain_ticks[s] + 1'b1;
      end
    end
  end

  // Walk requests: release walks first, then failure reports
  logic                    walk_req_valid_q;
  logic       [DEST_W-1:0] walk_req_dest_q;
  walk_kind_e              walk_req_kind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_req_valid_q <= 1'b0;
      walk_req_dest_q  <= '0;
      walk_req_kind_q  <= WALK_ABORT;
    end else if (release_request || report_take || walk_req_valid_q) begin
      walk_req_valid_q <= release_request | report_take;
      walk_req_dest_q  <= release_request ? release_dest : report_offer;
      walk_req_kind_q  <= release_request ? WALK_RELEASE : WALK_ABORT;
    end
  end

  assign walk.req_valid = walk_req_valid_q;
  assign walk.req_dest  = walk_req_dest_q;
  assign walk.req_kind  = walk_req_kind_q;

  // Error log: expired drains first, then failure reports
  logic              log_valid_q;
  logic [DEST_W-1:0] log_dest_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
      log_dest_q  <= '0;
    end else if (slot_expired_apply || report_take || log_valid_q) begin
      log_valid_q <= slot_expired_apply | report_take;
      log_dest_q  <= slot_expired_apply ? drain_dest[event_slot] : report_offer;
    end
  end

  always_comb begin
    log.valid    = log_valid_q;
    log.rec      = '0;
    log.rec.code = ERR_DEST_FAILED;
    log.rec.dest = log_dest_q;
  end

  // Command answer
  logic cmd_done_q;
  logic cmd_refused_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_done_q    <= 1'b0;
      cmd_refused_q <= 1'b0;
    end else if (hcmd.cmd_valid || cmd_done_q) begin
      cmd_done_q    <= hcmd.cmd_valid;
      cmd_refused_q <= hcmd.cmd_valid & !cmd_accept;
    end
  end

  assign hcmd.cmd_done     = cmd_done_q;
  assign hcmd.cmd_refused  = cmd_refused_q;

  // Status reads
  assign hcmd.rd_state     = dest_state[hcmd.rd_dest];
  assign hcmd.rd_strikes   = dest_strikes[hcmd.rd_dest];
  assign hcmd.rd_walk_busy = walk_busy[hcmd.rd_dest];

  for (genvar s = 0; s < NUM_DRAINS; s++) begin : g_busy
    assign hcmd.drains_busy[s] = (drain_phase[s] != DRAIN_FREE);
  end

  assign pwr.drain_busy = |hcmd.drains_busy;

  // Events; two destinations can turn SUSPECT in one cycle, so the extra
  // pulse waits in a backlog counter.
  logic [SUSPECT_BACKLOG_W-1:0] suspect_backlog;
  logic [SUSPECT_BACKLOG_W-1:0] suspect_total;
  logic                         evt_suspect_q;
  logic                         evt_failed_q;
  logic                         evt_drain_timeout_q;
  logic                         evt_drain_done_q;

  assign suspect_total = suspect_backlog + SUSPECT_BACKLOG_W'(strike_suspect[0]) +
                         SUSPECT_BACKLOG_W'(strike_suspect[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      suspect_backlog     <= '0;
      evt_suspect_q       <= 1'b0;
      evt_failed_q        <= 1'b0;
      evt_drain_timeout_q <= 1'b0;
      evt_drain_done_q    <= 1'b0;
    end else if ((suspect_total != '0) || report_take || slot_event_apply || evt_suspect_q ||
                 evt_failed_q || evt_drain_timeout_q || evt_drain_done_q) begin
      suspect_backlog     <= (suspect_total != '0) ? suspect_total - 1'b1 : '0;
      evt_suspect_q       <= (suspect_total != '0);
      evt_failed_q        <= report_take;
      evt_drain_timeout_q <= slot_expired_apply;
      evt_drain_done_q    <= slot_released_apply;
    end
  end

  // Drain answers that start no release walk, one cycle after the answer
  logic drain_dropped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_dropped_q <= 1'b0;
    end else if (drain.answer_valid || drain_dropped_q) begin
      drain_dropped_q <= drain.answer_valid && !(|answer_taken);
    end
  end

  assign drain_dropped = drain_dropped_q;

  always_comb begin
    evt               = '0;
    evt.dest_suspect  = evt_suspect_q;
    evt.dest_failed   = evt_failed_q;
    evt.drain_timeout = evt_drain_timeout_q;
    evt.drain_done    = evt_drain_done_q;
  end

  // Only the health settings are used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{cfg, walk.done_kind};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

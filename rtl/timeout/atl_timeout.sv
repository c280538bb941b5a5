// Timeout engine. Allocation stamps each tag's timer entry with its class's
// current epoch, and a sweep reads one timer word per cycle while any tag is
// live or a walk is queued. The word is judged the next cycle and its due
// entries and walk hits are registered, then set into the expired map and
// the per-walk maps a cycle later. Two lanes (reads, writes) drain the maps
// into the table one event per cycle each.
module atl_timeout #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    parameter int unsigned FLAG_GROUP_W = 32,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned DEST_W = $clog2(NUM_DEST)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  atl_pkg::atl_cfg_t     cfg,
           atl_alloc_if.timer     alloc,
           atl_tagstate_if.client tagstate,
           atl_abort_if.timer     abort_rd,
           atl_abort_if.timer     abort_wr,
           atl_walk_if.timer      walk,
           atl_tick_if.timer      timebase,
    output atl_pkg::atl_evt_t     evt
);

  import atl_pkg::*;

  localparam int unsigned ENTRIES_PER_WORD = 8;
  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES_PER_WORD);
  localparam int unsigned NUM_WORDS = NUM_TAGS / ENTRIES_PER_WORD;
  localparam int unsigned WORD_W = $clog2(NUM_WORDS);
  localparam int unsigned NUM_WALKS = 4;
  localparam int unsigned WALK_IDX_W = $clog2(NUM_WALKS);
  localparam int unsigned NUM_WALK_FLAGS = 2 * NUM_DEST;
  localparam int unsigned FLAG_W = $clog2(NUM_WALK_FLAGS);
  localparam int unsigned NUM_FLAG_GROUPS = NUM_WALK_FLAGS / FLAG_GROUP_W;
  localparam int unsigned NUM_LANES = 2;

  // An entry is due once its age reaches T/E + 1 epochs
  localparam logic [EPOCH_W-1:0] DUE_AGE = EPOCH_W'((1 << (EPOCH_W - 1)) + 1);

  typedef struct packed {
    logic [EPOCH_W-1:0] issue;
    logic [CLASS_W-1:0] tclass;
    logic [DEST_W-1:0]  dest;
    logic               write;
    logic [LEN_W-1:0]   len;
  } timer_entry_t;

  localparam int unsigned ENTRY_W = $bits(timer_entry_t);
  localparam int unsigned RAM_W = ENTRIES_PER_WORD * ENTRY_W;

  typedef struct packed {
    logic              write;
    logic [LEN_W-1:0]  len;
    logic [DEST_W-1:0] dest;
  } tag_info_t;

  typedef enum logic [1:0] {
    WALK_FREE = 2'd0,
    WALK_WAIT = 2'd1,
    WALK_PASS = 2'd2,
    WALK_END  = 2'd3
  } walk_phase_e;

  // Timebase and epochs
  logic                                tick;
  logic [NUM_CLASSES-1:0][EPOCH_W-1:0] epoch;

  atl_timeout_timebase #(
      .NUM_CLASSES(NUM_CLASSES),
      .EPOCH_W    (EPOCH_W)
  ) u_timebase (
      .clk         (clk),
      .rst_n       (rst_n),
      .timebase_div(cfg.timebase_div),
      .epoch_ticks (cfg.epoch_ticks),
      .tick        (tick),
      .epoch       (epoch)
  );

  assign timebase.tick = tick;

  // Timer write stage
  //
  // The allocation is registered before the RAM, so the RAM's write port
  // moves only when a tag is allocated and never follows the epoch counters.
  logic         [          WORD_W-1:0] alloc_word;
  logic         [     ENTRY_IDX_W-1:0] alloc_slot;
  logic                                write_valid_q;
  logic         [          WORD_W-1:0] write_word_q;
  logic         [     ENTRY_IDX_W-1:0] write_slot_q;
  logic         [ENTRIES_PER_WORD-1:0] write_select_q;
  timer_entry_t                        write_entry_q;
  logic         [           RAM_W-1:0] write_mask;

  assign alloc_word = alloc.tag[TAG_W-1:ENTRY_IDX_W];
  assign alloc_slot = alloc.tag[ENTRY_IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else if (alloc.valid || write_valid_q) begin
      write_valid_q <= alloc.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc.valid) begin
      write_word_q         <= alloc_word;
      write_slot_q         <= alloc_slot;
      write_select_q       <= ENTRIES_PER_WORD'(1) << alloc_slot;
      write_entry_q.issue  <= epoch[alloc.tclass];
      write_entry_q.tclass <= alloc.tclass;
      write_entry_q.dest   <= alloc.dest;
      write_entry_q.write  <= alloc.write;
      write_entry_q.len    <= alloc.len;
    end
  end

  assign write_mask = RAM_W'({ENTRY_W{1'b1}}) << (write_slot_q * ENTRY_W);

  // Sweep read
  logic                                sweep_run;
  logic         [          WORD_W-1:0] sweep_word;
  logic         [           RAM_W-1:0] ram_rd_data;
  logic                                read_valid_q;
  logic         [          WORD_W-1:0] read_word_q;
  logic         [ENTRIES_PER_WORD-1:0] forward_hit_q;
  timer_entry_t                        forward_entry_q;
  logic                                walk_queued;
  logic         [       NUM_WALKS-1:0] walk_sweeping;

  assign sweep_run = tagstate.any_live | walk_queued;

  atl_ram_1r1w #(
      .WORDS(NUM_WORDS),
      .WIDTH(RAM_W)
  ) u_timer_ram (
      .clk    (clk),
      .rd_en  (sweep_run),
      .rd_addr(sweep_word),
      .rd_data(ram_rd_data),
      .wr_en  (write_valid_q),
      .wr_addr(write_word_q),
      .wr_data({ENTRIES_PER_WORD{write_entry_q}}),
      .wr_mask(write_mask)
  );

  // Forwarding into the judge stage
  //
  // The RAM returns the old word while that word is written. An allocation
  // one cycle before the read is being written as the word is read, so we
  // keep its entry. One made in the read cycle is still in the write stage
  // while the word is judged and is merged from there. One made in the
  // judge cycle needs no merge, because its tag is free in that cycle and
  // the judge mask drops whatever the old entry says. The slot selects come
  // from a one-hot copy of the write slot, because the decode of write_slot_q
  // also drives the whole write mask and is slow.
  logic                        forward_word;
  logic [ENTRIES_PER_WORD-1:0] merge_hit;

  assign forward_word = sweep_run & write_valid_q & (write_word_q == sweep_word);
  assign merge_hit    = (write_valid_q && (write_word_q == read_word_q)) ? write_select_q : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_word    <= '0;
      read_valid_q  <= 1'b0;
      read_word_q   <= '0;
      forward_hit_q <= '0;
    end else if (sweep_run || read_valid_q) begin
      read_valid_q  <= sweep_run;
      forward_hit_q <= forward_word ? write_select_q : '0;
      if (sweep_run) begin
        sweep_word  <= sweep_word + 1'b1;
        read_word_q <= sweep_word;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (forward_word) begin
      forward_entry_q <= write_entry_q;
    end
  end

  // Due check on the word just read
  timer_entry_t [ENTRIES_PER_WORD-1:0]             word_entry;
  logic         [ENTRIES_PER_WORD-1:0]             entry_due;
  logic         [         EPOCH_W-1:0]             entry_age     [ENTRIES_PER_WORD];
  logic         [       NUM_WALKS-1:0]             entry_walk_hit[ENTRIES_PER_WORD];
  logic         [       NUM_WALKS-1:0][DEST_W-1:0] walk_dest;
  walk_kind_e   [       NUM_WALKS-1:0]             walk_kind;
  walk_phase_e  [       NUM_WALKS-1:0]             walk_phase;

  for (genvar i = 0; i < ENTRIES_PER_WORD; i++) begin : g_entry
    always_comb begin
      word_entry[i] = ram_rd_data[i*ENTRY_W+:ENTRY_W];
      if (forward_hit_q[i]) begin
        word_entry[i] = forward_entry_q;
      end
      if (merge_hit[i]) begin
        word_entry[i] = write_entry_q;
      end
    end

    assign entry_age[i] = epoch[word_entry[i].tclass] - word_entry[i].issue;
    assign entry_due[i] = read_valid_q & (entry_age[i] >= DUE_AGE);

    for (genvar s = 0; s < NUM_WALKS; s++) begin : g_walk_hit
      assign entry_walk_hit[i][s] = walk_sweeping[s] & (word_entry[i].dest == walk_dest[s]);
    end
  end

  // Mark stage
  //
  // A mark is kept only if its tag is live (quarantined, for a release walk)
  // both in the judge cycle and in the cycle it is set into a map. A tag
  // always spends a cycle free between two requests, so the two checks see
  // one owner, and an entry judged while its tag is being reallocated never
  // marks the new request.
  logic [ENTRIES_PER_WORD-1:0]                       word_live;
  logic [ENTRIES_PER_WORD-1:0]                       word_quarantined;
  logic                                              mark_valid_q;
  logic [          WORD_W-1:0]                       mark_word_q;
  logic [ENTRIES_PER_WORD-1:0]                       mark_due_q;
  logic [       NUM_WALKS-1:0][ENTRIES_PER_WORD-1:0] mark_walk_q;
  logic [       NUM_WALKS-1:0]                       mark_walk_pending;

  assign word_live        = tagstate.live[{read_word_q, ENTRY_IDX_W'(0)}+:ENTRIES_PER_WORD];
  assign word_quarantined = tagstate.quarantined[{read_word_q, ENTRY_IDX_W'(0)}+:ENTRIES_PER_WORD];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
    end else if (read_valid_q || mark_valid_q) begin
      mark_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      mark_word_q <= read_word_q;
      mark_due_q  <= entry_due & word_live;
    end
  end

  for (genvar s = 0; s < NUM_WALKS; s++) begin : g_mark_walk
    logic [ENTRIES_PER_WORD-1:0] word_keep;
    logic [ENTRIES_PER_WORD-1:0] word_hit;

    assign word_keep = (walk_kind[s] == WALK_RELEASE) ? word_quarantined : word_live;

    for (genvar i = 0; i < ENTRIES_PER_WORD; i++) begin : g_hit
      assign word_hit[i] = entry_walk_hit[i][s];
    end

    always_ff @(posedge clk) begin
      if (read_valid_q) begin
        mark_walk_q[s] <= word_hit & word_keep;
      end
    end

    assign mark_walk_pending[s] = mark_valid_q & (|mark_walk_q[s]);
  end

  // Marks from the stage
  logic [ NUM_TAGS-1:0]               expired_set;
  logic [NUM_WALKS-1:0][NUM_TAGS-1:0] walk_set;

  always_comb begin
    expired_set = '0;
    walk_set    = '0;
    for (int i = 0; i < ENTRIES_PER_WORD; i++) begin
      expired_set[{mark_word_q, ENTRY_IDX_W'(i)}] = mark_valid_q & mark_due_q[i];
      for (int s = 0; s < NUM_WALKS; s++) begin
        walk_set[s][{mark_word_q, ENTRY_IDX_W'(i)}] = mark_valid_q & mark_walk_q[s][i];
      end
    end
  end

  // Tag info for the lanes, written only at allocation
  tag_info_t [NUM_TAGS-1:0] tag_info;
  logic      [NUM_TAGS-1:0] tag_write;
  tag_info_t                alloc_info;

  assign alloc_info.write = alloc.write;
  assign alloc_info.len   = alloc.len;
  assign alloc_info.dest  = alloc.dest;

  atl_gated_bank #(
      .WIDTH     ($bits(tag_info_t)),
      .DEPTH     (NUM_TAGS),
      .GROUP_SIZE(ENTRIES_PER_WORD)
  ) u_info_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (alloc.valid),
      .waddr(alloc.tag),
      .wdata(alloc_info),
      .q    (tag_info)
  );

  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_info
    assign tag_write[t] = tag_info[t].write;
  end

  // Expired and walk maps
  logic [ NUM_TAGS-1:0]               expired_q;
  logic [NUM_WALKS-1:0][NUM_TAGS-1:0] walk_map_q;
  logic [ NUM_TAGS-1:0]               walk_abort_any;
  logic [ NUM_TAGS-1:0]               walk_release_any;
  logic [ NUM_TAGS-1:0]               emit_clear;
  logic [ NUM_TAGS-1:0]               candidates;

  always_comb begin
    walk_abort_any   = '0;
    walk_release_any = '0;
    for (int s = 0; s < NUM_WALKS; s++) begin
      if (walk_kind[s] == WALK_RELEASE) begin
        walk_release_any |= walk_map_q[s];
      end else begin
        walk_abort_any |= walk_map_q[s];
      end
    end
  end

  // Only tags still in their marked state are offered, so a lane never holds
  // a tag whose request ended in the cycle before the offer
  assign candidates = ((expired_q | walk_abort_any) & tagstate.live) |
      (walk_release_any & tagstate.quarantined);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expired_q <= '0;
    end else if (mark_valid_q || (|expired_q)) begin
      expired_q <= (expired_q | expired_set) & tagstate.live & ~emit_clear;
    end
  end

  for (genvar s = 0; s < NUM_WALKS; s++) begin : g_walk_map
    logic [NUM_TAGS-1:0] walk_keep;

    assign walk_keep = (walk_kind[s] == WALK_RELEASE) ? tagstate.quarantined : tagstate.live;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        walk_map_q[s] <= '0;
      end else if (mark_valid_q || (|walk_map_q[s])) begin
        walk_map_q[s] <= (walk_map_q[s] | walk_set[s]) & walk_keep & ~emit_clear;
      end
    end
  end

  // Emission lanes, lane 0 reads and lane 1 writes
  logic        [NUM_LANES-1:0]            offer_valid;
  logic        [NUM_LANES-1:0][TAG_W-1:0] offer_tag;
  logic        [NUM_LANES-1:0]            lane_valid_q;
  logic        [NUM_LANES-1:0][TAG_W-1:0] lane_tag_q;
  abort_kind_e [NUM_LANES-1:0]            lane_kind_q;
  tag_info_t   [NUM_LANES-1:0]            lane_info_q;
  logic        [NUM_LANES-1:0]            lane_out_valid;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic        [NUM_TAGS-1:0] lane_request;
    abort_kind_e                offer_kind;
    logic                       tag_present;

    assign lane_request = candidates & ((l == 0) ? ~tag_write : tag_write);

    atl_rr_pick #(
        .WIDTH  (NUM_TAGS),
        .GROUP_W(ENTRIES_PER_WORD)
    ) u_pick (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (lane_request),
        .offer_valid(offer_valid[l]),
        .offer_index(offer_tag[l])
    );

    // A tag can carry a walk mark and a timeout at once; the walk kind wins
    always_comb begin
      if (walk_abort_any[offer_tag[l]]) begin
        offer_kind = ABORT_DEST;
      end else if (walk_release_any[offer_tag[l]]) begin
        offer_kind = RELEASE_DRAIN;
      end else begin
        offer_kind = ABORT_TIMEOUT;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lane_valid_q[l] <= 1'b0;
      end else if (offer_valid[l] || lane_valid_q[l]) begin
        lane_valid_q[l] <= offer_valid[l];
      end
    end

    always_ff @(posedge clk) begin
      if (offer_valid[l]) begin
        lane_tag_q[l]  <= offer_tag[l];
        lane_kind_q[l] <= offer_kind;
        lane_info_q[l] <= tag_info[offer_tag[l]];
      end
    end

    // Drop the event if its tag changed state while it sat in this stage
    assign tag_present = (lane_kind_q[l] == RELEASE_DRAIN) ? tagstate.quarantined[lane_tag_q[l]]
                                                           : tagstate.live[lane_tag_q[l]];
    assign lane_out_valid[l] = lane_valid_q[l] & tag_present;
  end

  always_comb begin
    emit_clear = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (offer_valid[l]) begin
        emit_clear[offer_tag[l]] = 1'b1;
      end
    end
  end

  assign abort_rd.valid = lane_out_valid[0];
  assign abort_rd.tag   = lane_tag_q[0];
  assign abort_rd.kind  = lane_kind_q[0];
  assign abort_rd.write = lane_info_q[0].write;
  assign abort_rd.len   = lane_info_q[0].len;
  assign abort_rd.dest  = lane_info_q[0].dest;

  assign abort_wr.valid = lane_out_valid[1];
  assign abort_wr.tag   = lane_tag_q[1];
  assign abort_wr.kind  = lane_kind_q[1];
  assign abort_wr.write = lane_info_q[1].write;
  assign abort_wr.len   = lane_info_q[1].len;
  assign abort_wr.dest  = lane_info_q[1].dest;

  // Walk request flags, one per destination and kind
  logic [NUM_WALK_FLAGS-1:0] flag_q;
  logic [NUM_WALK_FLAGS-1:0] flag_set;
  logic [NUM_WALK_FLAGS-1:0] flag_clear;
  logic [        FLAG_W-1:0] req_flag;
  logic                      flag_offer_valid;
  logic [        FLAG_W-1:0] flag_offer;
  logic                      walk_load;
  logic [    WALK_IDX_W-1:0] walk_free_idx;
  logic                      walk_free_any;

  assign req_flag = {walk.req_dest, walk.req_kind};

  always_comb begin
    flag_set   = '0;
    flag_clear = '0;
    if (walk.req_valid) begin
      flag_set[req_flag] = 1'b1;
    end
    if (walk_load) begin
      flag_clear[flag_offer] = 1'b1;
    end
  end

  // Flags keep a plain gate per group, as requests set them and walk loads clear them
  for (genvar g = 0; g < NUM_FLAG_GROUPS; g++) begin : g_flag_bank
    logic                    bank_en;
    logic                    bank_clk;
    logic [FLAG_GROUP_W-1:0] bank_set;
    logic [FLAG_GROUP_W-1:0] bank_clear;

    assign bank_set   = flag_set[g*FLAG_GROUP_W+:FLAG_GROUP_W];
    assign bank_clear = flag_clear[g*FLAG_GROUP_W+:FLAG_GROUP_W];
    assign bank_en    = !rst_n || (|bank_set) || (|bank_clear);

    atl_clock_gate u_gate (
        .clk      (clk),
        .en       (bank_en),
        .test_en  (1'b0),
        .clk_gated(bank_clk)
    );

    logic [FLAG_GROUP_W-1:0] bank_flags;

    // A request in the cycle its flag is taken stays queued for another walk
    always_ff @(posedge bank_clk) begin
      if (!rst_n) begin
        bank_flags <= '0;
      end else if (bank_en) begin
        bank_flags <= (bank_flags & ~bank_clear) | bank_set;
      end
    end

    assign flag_q[g*FLAG_GROUP_W+:FLAG_GROUP_W] = bank_flags;
  end

  atl_rr_pick #(
      .WIDTH  (NUM_WALK_FLAGS),
      .GROUP_W(FLAG_GROUP_W)
  ) u_flag_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (flag_q),
      .offer_valid(flag_offer_valid),
      .offer_index(flag_offer)
  );

  // Walk slots
  logic                  pass_start;
  logic                  pass_end;
  logic [ NUM_WALKS-1:0] walk_map_empty;
  logic [ NUM_WALKS-1:0] walk_finished;
  logic                  done_pick_any;
  logic [WALK_IDX_W-1:0] done_pick;

  always_comb begin
    walk_free_any = 1'b0;
    walk_free_idx = '0;
    for (int s = NUM_WALKS - 1; s >= 0; s--) begin
      if (walk_phase[s] == WALK_FREE) begin
        walk_free_any = 1'b1;
        walk_free_idx = WALK_IDX_W'(s);
      end
    end
  end

  assign walk_load  = flag_offer_valid & walk_free_any;
  assign pass_start = read_valid_q & (read_word_q == '0);
  assign pass_end   = read_valid_q & (read_word_q == WORD_W'(NUM_WORDS - 1));

  for (genvar s = 0; s < NUM_WALKS; s++) begin : g_walk_slot
    assign walk_sweeping[s]  = read_valid_q & ((walk_phase[s] == WALK_PASS) |
                                              ((walk_phase[s] == WALK_WAIT) & pass_start));
    assign walk_map_empty[s] = ~|walk_map_q[s];
    assign walk_finished[s]  = (walk_phase[s] == WALK_END) & walk_map_empty[s] & ~mark_walk_pending[s];
  end

  always_comb begin
    done_pick_any = |walk_finished;
    done_pick     = '0;
    for (int s = NUM_WALKS - 1; s >= 0; s--) begin
      if (walk_finished[s]) begin
        done_pick = WALK_IDX_W'(s);
      end
    end
  end

  for (genvar s = 0; s < NUM_WALKS; s++) begin : g_walk_phase
    logic load_here;
    logic done_here;

    assign load_here = walk_load & (walk_free_idx == WALK_IDX_W'(s));
    assign done_here = done_pick_any & (done_pick == WALK_IDX_W'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        walk_phase[s] <= WALK_FREE;
      end else begin
        unique case (walk_phase[s])
          WALK_FREE: if (load_here) walk_phase[s] <= WALK_WAIT;
          WALK_WAIT: if (pass_start) walk_phase[s] <= WALK_PASS;
          WALK_PASS: if (pass_end) walk_phase[s] <= WALK_END;
          WALK_END:  if (done_here) walk_phase[s] <= WALK_FREE;
          default:   walk_phase[s] <= WALK_FREE;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        walk_dest[s] <= '0;
        walk_kind[s] <= WALK_ABORT;
      end else if (load_here) begin
        walk_dest[s] <= flag_offer[FLAG_W-1:1];
        walk_kind[s] <= walk_kind_e'(flag_offer[0]);
      end
    end
  end

  always_comb begin
    walk_queued = |flag_q;
    for (int s = 0; s < NUM_WALKS; s++) begin
      if ((walk_phase[s] == WALK_WAIT) || (walk_phase[s] == WALK_PASS)) begin
        walk_queued = 1'b1;
      end
    end
  end

  // Walk completion
  logic                    done_valid_q;
  logic       [DEST_W-1:0] done_dest_q;
  walk_kind_e              done_kind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_dest_q  <= '0;
      done_kind_q  <= WALK_ABORT;
    end else if (done_pick_any || done_valid_q) begin
      done_valid_q <= done_pick_any;
      if (done_pick_any) begin
        done_dest_q <= walk_dest[done_pick];
        done_kind_q <= walk_kind[done_pick];
      end
    end
  end

  assign walk.done_valid = done_valid_q;
  assign walk.done_dest = done_dest_q;
  assign walk.done_kind = done_kind_q;

  // The table counts the aborts that take effect
  assign evt = '0;

  // Inputs not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg, tagstate.any_quarantined, tagstate.any_busy, abort_rd.accepted, abort_wr.accepted
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

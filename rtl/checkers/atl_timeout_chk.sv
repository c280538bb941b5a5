// Assertions bound to atl_timeout
module atl_timeout_chk #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned DEST_W = $clog2(NUM_DEST),
    localparam int unsigned ENTRIES_PER_WORD = 8,
    localparam int unsigned NUM_WALKS = 4,
    localparam int unsigned WORD_W = TAG_W - $clog2(ENTRIES_PER_WORD),
    localparam int unsigned ENTRY_W = atl_pkg::EPOCH_W + atl_pkg::CLASS_W + DEST_W + 1 +
        atl_pkg::LEN_W
) (
    input logic                                                                  clk,
    input logic                                                                  rst_n,
    input logic                 [            NUM_TAGS-1:0]                       live,
    input logic                 [            NUM_TAGS-1:0]                       quarantined,
    input logic                                                                  any_live,
    input logic                                                                  rd_valid,
    input logic                 [               TAG_W-1:0]                       rd_tag,
    input atl_pkg::abort_kind_e                                                  rd_kind,
    input logic                                                                  rd_write,
    input logic                                                                  wr_valid,
    input logic                 [               TAG_W-1:0]                       wr_tag,
    input atl_pkg::abort_kind_e                                                  wr_kind,
    input logic                                                                  wr_write,
    input logic                                                                  walk_queued,
    input logic                                                                  ram_rd_en,
    input logic                                                                  ram_wr_en,
    input logic                 [              WORD_W-1:0]                       ram_wr_addr,
    input logic                 [ENTRIES_PER_WORD*ENTRY_W-1:0]                   ram_wr_data,
    input logic                 [ENTRIES_PER_WORD*ENTRY_W-1:0]                   ram_wr_mask,
    input logic                                                                  alloc_valid,
    input logic                 [               TAG_W-1:0]                       alloc_tag,
    input logic                                                                  alloc_write,
    input logic                 [      atl_pkg::LEN_W-1:0]                       alloc_len,
    input logic                 [              DEST_W-1:0]                       alloc_dest,
    input logic                 [    atl_pkg::CLASS_W-1:0]                       alloc_tclass,
    input logic                 [              WORD_W-1:0]                       sweep_word,
    input logic                                                                  read_valid,
    input logic                 [              WORD_W-1:0]                       read_word,
    input logic                 [ENTRIES_PER_WORD*ENTRY_W-1:0]                   judged_entries,
    input logic                                                                  mark_valid,
    input logic                 [            NUM_TAGS-1:0]                       expired_set,
    input logic                 [           NUM_WALKS-1:0][NUM_TAGS-1:0]         walk_set,
    input logic                 [            NUM_TAGS-1:0]                       expired_q,
    input logic                 [            NUM_TAGS-1:0]                       walk_abort_any,
    input logic                 [            NUM_TAGS-1:0]                       walk_release_any,
    input logic                 [atl_pkg::NUM_CLASSES-1:0][atl_pkg::EPOCH_W-1:0] epoch,
    input logic                                                                  done_valid
);

  // Assertions wait for the unit's first reset
  logic reset_seen;

  atl_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  import atl_pkg::*;

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition is not sampled, so an attempt started at the last
  // reset edge can run on after the reset. Properties over more than one cycle
  // therefore also take the sampled rst_n in their antecedent.
  default disable iff (!rst_n || !reset_seen);

  // Tag state of the last two cycles
  logic [NUM_TAGS-1:0] live_q;
  logic [NUM_TAGS-1:0] live_qq;
  logic [NUM_TAGS-1:0] quarantined_q;
  logic [NUM_TAGS-1:0] quarantined_qq;
  logic [         1:0] run_count;

  always_ff @(posedge clk) begin
    live_q         <= live;
    live_qq        <= live_q;
    quarantined_q  <= quarantined;
    quarantined_qq <= quarantined_q;
    if (!rst_n) begin
      run_count <= '0;
    end else if (run_count != 2'd3) begin
      run_count <= run_count + 1'b1;
    end
  end

  // Walk marks of the stage, any walk
  logic [NUM_TAGS-1:0] walk_set_any;

  always_comb begin
    walk_set_any = '0;
    for (int s = 0; s < NUM_WALKS; s++) begin
      walk_set_any |= walk_set[s];
    end
  end

  // Timer entries as allocation made them
  logic [ENTRY_W-1:0] written[NUM_TAGS];

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      written[alloc_tag] <= {epoch[alloc_tclass], alloc_tclass, alloc_dest, alloc_write, alloc_len};
    end
  end

  // Lane contents
  a_rd_lane_reads :
  assert property (rd_valid |-> !rd_write);
  a_wr_lane_writes :
  assert property (wr_valid |-> wr_write);
  a_rd_kind_known :
  assert property (rd_valid |-> rd_kind inside {ABORT_TIMEOUT, ABORT_DEST, RELEASE_DRAIN});
  a_wr_kind_known :
  assert property (wr_valid |-> wr_kind inside {ABORT_TIMEOUT, ABORT_DEST, RELEASE_DRAIN});
  a_lanes_distinct :
  assert property (rd_valid && wr_valid |-> rd_tag != wr_tag);

  // Marks never outlive their request
  //
  // A tag spends at least one cycle free between two requests, so a state
  // held over two cycles belongs to one request.
  a_rd_tag_present :
  assert property (rd_valid |-> ((rd_kind == RELEASE_DRAIN) ? quarantined[rd_tag] : live[rd_tag]));
  a_wr_tag_present :
  assert property (wr_valid |-> ((wr_kind == RELEASE_DRAIN) ? quarantined[wr_tag] : live[wr_tag]));
  a_rd_same_request :
  assert property (rd_valid && run_count != 2'd0 |->
      ((rd_kind == RELEASE_DRAIN) ? quarantined_q[rd_tag] : live_q[rd_tag]));
  a_wr_same_request :
  assert property (wr_valid && run_count != 2'd0 |->
      ((wr_kind == RELEASE_DRAIN) ? quarantined_q[wr_tag] : live_q[wr_tag]));
  a_expired_live :
  assert property (run_count == 2'd3 |-> (expired_q & ~(live_q & live_qq)) == '0);
  a_walk_abort_live :
  assert property (run_count == 2'd3 |-> (walk_abort_any & ~(live_q & live_qq)) == '0);
  a_walk_release_quarantined :
  assert property (run_count == 2'd3 |->
      (walk_release_any & ~(quarantined_q & quarantined_qq)) == '0);
  a_stage_marks_live :
  assert property (mark_valid && run_count != 2'd0 |->
      (expired_set & ~live_q) == '0 && (walk_set_any & ~(live_q | quarantined_q)) == '0);

  // An allocation into the word being judged gets no mark from the old entry
  a_judge_alloc_unmarked :
  assert property (rst_n && alloc_valid && read_valid && (alloc_tag[TAG_W-1:3] == read_word) |=>
      !expired_set[$past(alloc_tag)] && !walk_set_any[$past(alloc_tag)]);

  // Every live entry is judged by the entry its own allocation wrote,
  // including one written in the cycle its word was read
  for (genvar i = 0; i < ENTRIES_PER_WORD; i++) begin : g_judged
    logic [TAG_W-1:0] tag;

    assign tag = {read_word, 3'(i)};

    a_judged_own_entry :
    assert property (read_valid && live[tag] |->
        judged_entries[i*ENTRY_W+:ENTRY_W] == written[tag]);
  end

  a_sweep_sees_alloc :
  assert property (rst_n && ram_rd_en && alloc_valid && (alloc_tag[TAG_W-1:3] == sweep_word) |=>
      read_valid && (read_word == $past(sweep_word)));

  // Timer RAM write port moves only to write
  a_wr_bus_still :
  assert property ($past(rst_n) && !ram_wr_en |->
      $stable(ram_wr_addr) && $stable(ram_wr_data) && $stable(ram_wr_mask));

  // Sweep still when idle
  a_sweep_idle :
  assert property (!any_live && !walk_queued |-> !ram_rd_en);

  // Epochs step by one
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_epoch
    a_epoch_step :
    assert property ($past(
        rst_n
    ) |-> (epoch[c] == $past(
        epoch[c]
    )) || (epoch[c] == $past(
        epoch[c]
    ) + 1'b1));
  end

  // Coverage
  c_both_lanes :
  cover property (rd_valid && wr_valid);
  c_walk_done :
  cover property (done_valid);
  c_alloc_in_read_cycle :
  cover property (ram_rd_en && alloc_valid && (alloc_tag[TAG_W-1:3] == sweep_word));
  c_alloc_in_judge_cycle :
  cover property (read_valid && alloc_valid && (alloc_tag[TAG_W-1:3] == read_word));
  c_stage_mark_dropped :
  cover property (mark_valid && ((expired_set & ~live) != '0));

endmodule

bind atl_timeout atl_timeout_chk #(
    .NUM_TAGS(NUM_TAGS),
    .NUM_DEST(NUM_DEST)
) u_timeout_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .live            (tagstate.live),
    .quarantined     (tagstate.quarantined),
    .any_live        (tagstate.any_live),
    .rd_valid        (abort_rd.valid),
    .rd_tag          (abort_rd.tag),
    .rd_kind         (abort_rd.kind),
    .rd_write        (abort_rd.write),
    .wr_valid        (abort_wr.valid),
    .wr_tag          (abort_wr.tag),
    .wr_kind         (abort_wr.kind),
    .wr_write        (abort_wr.write),
    .walk_queued     (walk_queued),
    .ram_rd_en       (sweep_run),
    .ram_wr_en       (u_timer_ram.wr_en),
    .ram_wr_addr     (u_timer_ram.wr_addr),
    .ram_wr_data     (u_timer_ram.wr_data),
    .ram_wr_mask     (u_timer_ram.wr_mask),
    .alloc_valid     (alloc.valid),
    .alloc_tag       (alloc.tag),
    .alloc_write     (alloc.write),
    .alloc_len       (alloc.len),
    .alloc_dest      (alloc.dest),
    .alloc_tclass    (alloc.tclass),
    .sweep_word      (sweep_word),
    .read_valid      (read_valid_q),
    .read_word       (read_word_q),
    .judged_entries  (word_entry),
    .mark_valid      (mark_valid_q),
    .expired_set     (expired_set),
    .walk_set        (walk_set),
    .expired_q       (expired_q),
    .walk_abort_any  (walk_abort_any),
    .walk_release_any(walk_release_any),
    .epoch           (epoch),
    .done_valid      (walk.done_valid)
);

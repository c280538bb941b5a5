// Assertions bound to atl_timeout
module atl_timeout_chk #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS)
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
    input logic                 [            NUM_TAGS-1:0]                       expired_q,
    input logic                 [atl_pkg::NUM_CLASSES-1:0][atl_pkg::EPOCH_W-1:0] epoch,
    input logic                                                                  done_valid
);

  import atl_pkg::*;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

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
  a_rd_tag_present :
  assert property (rd_valid |-> ((rd_kind == RELEASE_DRAIN) ? quarantined[rd_tag] : live[rd_tag]));
  a_wr_tag_present :
  assert property (wr_valid |-> ((wr_kind == RELEASE_DRAIN) ? quarantined[wr_tag] : live[wr_tag]));
  a_expired_live :
  assert property ($past(rst_n) |-> (expired_q & ~$past(live)) == '0);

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

endmodule

bind atl_timeout atl_timeout_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_timeout_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .live       (tagstate.live),
    .quarantined(tagstate.quarantined),
    .any_live   (tagstate.any_live),
    .rd_valid   (abort_rd.valid),
    .rd_tag     (abort_rd.tag),
    .rd_kind    (abort_rd.kind),
    .rd_write   (abort_rd.write),
    .wr_valid   (abort_wr.valid),
    .wr_tag     (abort_wr.tag),
    .wr_kind    (abort_wr.kind),
    .wr_write   (abort_wr.write),
    .walk_queued(walk_queued),
    .ram_rd_en  (sweep_run),
    .expired_q  (expired_q),
    .epoch      (epoch),
    .done_valid (walk.done_valid)
);

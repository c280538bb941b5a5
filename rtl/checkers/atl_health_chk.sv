// Assertions bound to atl_health
module atl_health_chk #(
    parameter  int unsigned NUM_DEST    = atl_pkg::NUM_DEST,
    parameter  int unsigned NUM_LOOKUPS = 4,
    localparam int unsigned DEST_W      = $clog2(NUM_DEST)
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input atl_pkg::dest_state_e [           NUM_DEST-1:0]             dest_state,
    input logic                 [           NUM_DEST-1:0]             walk_busy,
    input logic                 [        NUM_LOOKUPS-1:0][DEST_W-1:0] lookup_dest,
    input atl_pkg::dest_state_e [        NUM_LOOKUPS-1:0]             lookup_state,
    input logic                                                       cmd_valid,
    input logic                                                       cmd_done,
    input logic                                                       cmd_refused,
    input logic                                                       walk_req_valid,
    input logic                 [             DEST_W-1:0]             walk_req_dest,
    input atl_pkg::walk_kind_e                                        walk_req_kind,
    input logic                                                       marker_valid,
    input logic                                                       marker_ready,
    input logic                 [             DEST_W-1:0]             marker_dest,
    input logic                 [  atl_pkg::MARKER_W-1:0]             marker_num,
    input logic                                                       log_valid,
    input atl_pkg::err_code_e                                         log_code,
    input logic                 [atl_pkg::NUM_DRAINS-1:0]             drains_busy,
    input logic                 [atl_pkg::NUM_DRAINS-1:0][DEST_W-1:0] drain_dest,
    input logic                                                       answer_valid,
    input logic                 [atl_pkg::NUM_DRAINS-1:0]             answer_taken,
    input logic                                                       drain_dropped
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

  // Command handshake
  a_cmd_done :
  assert property (rst_n && cmd_valid |=> cmd_done);
  a_cmd_done_only :
  assert property (rst_n && !cmd_valid |=> !cmd_done);
  a_refused_with_done :
  assert property (cmd_refused |-> cmd_done);

  // Walks are asked for in the right state
  a_abort_walk_failed :
  assert property (walk_req_valid && (walk_req_kind == WALK_ABORT) |->
                   dest_state[walk_req_dest] == DEST_FAILED && walk_busy[walk_req_dest]);
  a_release_walk_draining :
  assert property (walk_req_valid && (walk_req_kind == WALK_RELEASE) |->
                   dest_state[walk_req_dest] == DEST_DRAINING && walk_busy[walk_req_dest]);

  // Marker handshake holds until taken
  a_marker_stable :
  assert property (rst_n && marker_valid && !marker_ready |=> marker_valid && $stable(
      marker_dest
  ) && $stable(
      marker_num
  ));
  a_marker_draining :
  assert property (marker_valid |-> dest_state[marker_dest] == DEST_DRAINING);

  a_log_code :
  assert property (log_valid |-> log_code == ERR_DEST_FAILED);

  // A busy drain slot owns a DRAINING destination, and no other slot shares it
  for (genvar s = 0; s < NUM_DRAINS; s++) begin : g_slot
    a_slot_draining :
    assert property (drains_busy[s] |-> dest_state[drain_dest[s]] == DEST_DRAINING);
    for (genvar t = s + 1; t < NUM_DRAINS; t++) begin : g_other
      a_slot_distinct :
      assert property (drains_busy[s] && drains_busy[t] |-> drain_dest[s] != drain_dest[t]);
    end
  end

  // Drain answers: at most one slot takes an answer, and a drop pulse
  // follows exactly the answers that no slot took
  a_answer_one_slot :
  assert property ($onehot0(answer_taken));
  a_answer_taken_valid :
  assert property ((|answer_taken) |-> answer_valid);
  a_drop_after_answer :
  assert property (drain_dropped |-> $past(answer_valid) && !$past(|answer_taken));
  a_drop_for_answer :
  assert property (rst_n && answer_valid && !(|answer_taken) |=> drain_dropped);

  // Every lookup answer is the state that its destination has in the cycle
  // the answer is seen. A client can present an unknown destination while it
  // holds no request, because its destination registers are not reset, so
  // those cycles are skipped.
  for (genvar p = 0; p < NUM_LOOKUPS; p++) begin : g_lookup
    logic                 [DEST_W-1:0] presented;
    atl_pkg::dest_state_e              state_presented;

    always_ff @(posedge clk) begin
      presented       <= lookup_dest[p];
      state_presented <= dest_state[lookup_dest[p]];
    end

    a_lookup_current :
    assert property (!$isunknown(presented) |-> lookup_state[p] == dest_state[presented]);

    // Answers that differ from the state the destination had when presented,
    // out of reset in both cycles
    c_lookup_forwarded :
    cover property ($past(rst_n) && (lookup_state[p] != state_presented));
  end

  // Coverage
  c_drain_dropped :
  cover property (drain_dropped);
  c_refused :
  cover property (cmd_refused);
  c_all_drains :
  cover property (&drains_busy);

endmodule

bind atl_health atl_health_chk #(
    .NUM_DEST(NUM_DEST)
) u_health_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .dest_state    (dest_state),
    .walk_busy     (walk_busy),
    .lookup_dest   ({lookup3.dest, lookup2.dest, lookup1.dest, lookup0.dest}),
    .lookup_state  ({lookup3.state, lookup2.state, lookup1.state, lookup0.state}),
    .cmd_valid     (hcmd.cmd_valid),
    .cmd_done      (hcmd.cmd_done),
    .cmd_refused   (hcmd.cmd_refused),
    .walk_req_valid(walk.req_valid),
    .walk_req_dest (walk.req_dest),
    .walk_req_kind (walk.req_kind),
    .marker_valid  (drain.marker_valid),
    .marker_ready  (drain.marker_ready),
    .marker_dest   (drain.marker_dest),
    .marker_num    (drain.marker_num),
    .log_valid     (log.valid),
    .log_code      (log.rec.code),
    .drains_busy   (hcmd.drains_busy),
    .drain_dest    (drain_dest),
    .answer_valid  (drain.answer_valid),
    .answer_taken  (answer_taken),
    .drain_dropped (drain_dropped)
);

// Flat-port wrapper around atl_health for the unit testbench
module atl_health_tb #(
    parameter  int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    localparam int unsigned DEST_W   = $clog2(NUM_DEST)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [  atl_pkg::STRIKE_W-1:0] suspect_threshold,
    input  logic [  atl_pkg::STRIKE_W-1:0] fail_threshold,
    input  logic [                   15:0] drain_timeout_ticks,
    input  logic                           session_valid,
    input  logic [ atl_pkg::SESSION_W-1:0] session,
    input  logic                           tick,
    input  logic                           lp_block,
    input  logic [                    1:0] strike_valid,
    input  logic [             DEST_W-1:0] strike_dest0,
    input  logic [             DEST_W-1:0] strike_dest1,
    input  logic                           clear_valid,
    input  logic [             DEST_W-1:0] clear_dest,
    input  logic                           cmd_valid,
    input  logic [                    1:0] cmd_kind,
    input  logic [             DEST_W-1:0] cmd_dest,
    output logic                           cmd_done,
    output logic                           cmd_refused,
    input  logic [             DEST_W-1:0] rd_dest,
    output logic [                    1:0] rd_state,
    output logic [  atl_pkg::STRIKE_W-1:0] rd_strikes,
    output logic                           rd_walk_busy,
    output logic [atl_pkg::NUM_DRAINS-1:0] drains_busy,
    input  logic [             DEST_W-1:0] lookup_dest0,
    input  logic [             DEST_W-1:0] lookup_dest1,
    input  logic [             DEST_W-1:0] lookup_dest2,
    input  logic [             DEST_W-1:0] lookup_dest3,
    output logic [                    1:0] lookup_state0,
    output logic [                    1:0] lookup_state1,
    output logic [                    1:0] lookup_state2,
    output logic [                    1:0] lookup_state3,
    output logic                           walk_req_valid,
    output logic [             DEST_W-1:0] walk_req_dest,
    output logic                           walk_req_kind,
    input  logic                           walk_done_valid,
    input  logic [             DEST_W-1:0] walk_done_dest,
    input  logic                           walk_done_kind,
    output logic                           marker_valid,
    input  logic                           marker_ready,
    output logic [             DEST_W-1:0] marker_dest,
    output logic [  atl_pkg::MARKER_W-1:0] marker_num,
    input  logic                           answer_valid,
    input  logic [    atl_pkg::NODE_W-1:0] answer_src,
    input  logic [  atl_pkg::MARKER_W-1:0] answer_num,
    input  logic [ atl_pkg::SESSION_W-1:0] answer_session,
    output logic                           log_valid,
    output logic [                    3:0] log_code,
    output logic [             DEST_W-1:0] log_dest,
    output logic                           log_other_zero,
    output logic                           drain_busy,
    output logic                           evt_dest_suspect,
    output logic                           evt_dest_failed,
    output logic                           evt_drain_timeout,
    output logic                           evt_drain_done,
    output logic                           evt_other_zero,
    output logic                           drain_dropped
);

  atl_pkg::atl_cfg_t cfg;
  atl_pkg::atl_evt_t evt;
  atl_pkg::atl_evt_t evt_other;

  atl_strike_if #(.NUM_DEST(NUM_DEST)) strike ();
  atl_hcmd_if #(.NUM_DEST(NUM_DEST)) hcmd ();
  atl_hlookup_if #(.NUM_DEST(NUM_DEST)) lookup0 ();
  atl_hlookup_if #(.NUM_DEST(NUM_DEST)) lookup1 ();
  atl_hlookup_if #(.NUM_DEST(NUM_DEST)) lookup2 ();
  atl_hlookup_if #(.NUM_DEST(NUM_DEST)) lookup3 ();
  atl_walk_if #(.NUM_DEST(NUM_DEST)) walk ();
  atl_drain_if #(.NUM_DEST(NUM_DEST)) drain ();
  atl_tick_if timebase ();
  atl_log_if log ();
  atl_pwr_if pwr ();

  // Configuration
  always_comb begin
    cfg                     = '0;
    cfg.suspect_threshold   = suspect_threshold;
    cfg.fail_threshold      = fail_threshold;
    cfg.drain_timeout_ticks = drain_timeout_ticks;
    cfg.session_valid       = session_valid;
    cfg.session             = session;
  end

  assign timebase.tick = tick;

  assign strike.strike_valid = strike_valid;
  assign strike.strike_dest[0] = strike_dest0;
  assign strike.strike_dest[1] = strike_dest1;
  assign strike.clear_valid = clear_valid;
  assign strike.clear_dest = clear_dest;

  assign hcmd.cmd_valid = cmd_valid;
  assign hcmd.cmd_kind = atl_pkg::health_cmd_e'(cmd_kind);
  assign hcmd.cmd_dest = cmd_dest;
  assign cmd_done = hcmd.cmd_done;
  assign cmd_refused = hcmd.cmd_refused;
  assign hcmd.rd_dest = rd_dest;
  assign rd_state = hcmd.rd_state;
  assign rd_strikes = hcmd.rd_strikes;
  assign rd_walk_busy = hcmd.rd_walk_busy;
  assign drains_busy = hcmd.drains_busy;

  assign lookup0.dest = lookup_dest0;
  assign lookup1.dest = lookup_dest1;
  assign lookup2.dest = lookup_dest2;
  assign lookup3.dest = lookup_dest3;
  assign lookup_state0 = lookup0.state;
  assign lookup_state1 = lookup1.state;
  assign lookup_state2 = lookup2.state;
  assign lookup_state3 = lookup3.state;

  assign walk_req_valid = walk.req_valid;
  assign walk_req_dest = walk.req_dest;
  assign walk_req_kind = walk.req_kind;
  assign walk.done_valid = walk_done_valid;
  assign walk.done_dest = walk_done_dest;
  assign walk.done_kind = atl_pkg::walk_kind_e'(walk_done_kind);

  assign marker_valid = drain.marker_valid;
  assign drain.marker_ready = marker_ready;
  assign marker_dest = drain.marker_dest;
  assign marker_num = drain.marker_num;
  assign drain.answer_valid = answer_valid;
  assign drain.answer_src = answer_src;
  assign drain.answer_num = answer_num;
  assign drain.answer_session = answer_session;

  assign log_valid = log.valid;
  assign log_code = log.rec.code;
  assign log_dest = log.rec.dest;
  assign log_other_zero = (log.rec.tag == '0) && (log.rec.gen == '0) && (log.rec.id == '0) &&
                          (log.rec.addr == '0);

  assign drain_busy = pwr.drain_busy;
  assign pwr.lp_block = lp_block;

  // Unit's own events, and a check that it drives no other field
  always_comb begin
    evt_other               = evt;
    evt_other.dest_suspect  = 1'b0;
    evt_other.dest_failed   = 1'b0;
    evt_other.drain_timeout = 1'b0;
    evt_other.drain_done    = 1'b0;
  end

  assign evt_dest_suspect  = evt.dest_suspect;
  assign evt_dest_failed   = evt.dest_failed;
  assign evt_drain_timeout = evt.drain_timeout;
  assign evt_drain_done    = evt.drain_done;
  assign evt_other_zero    = (evt_other == '0);

  atl_health #(
      .NUM_DEST(NUM_DEST)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .strike       (strike),
      .hcmd         (hcmd),
      .lookup0      (lookup0),
      .lookup1      (lookup1),
      .lookup2      (lookup2),
      .lookup3      (lookup3),
      .walk         (walk),
      .drain        (drain),
      .timebase     (timebase),
      .log          (log),
      .pwr          (pwr),
      .evt          (evt),
      .drain_dropped(drain_dropped)
  );

endmodule

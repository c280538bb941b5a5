// Gate proof of the destination health banks, with the latch model of the clock
// gate, and of the registered lookups against them
module atl_health_gates #(
    parameter  int unsigned NUM_DEST = 8,
    parameter  int unsigned BANK_W   = 4,
    localparam int unsigned DEST_W   = $clog2(NUM_DEST)
) (
    input logic                                                      clk,
    input logic                                                      rst_free,
    input atl_pkg::atl_cfg_t                                         cfg_free,
    input logic                 [                   1:0]             strike_valid_free,
    input logic                 [                   1:0][DEST_W-1:0] strike_dest_free,
    input logic                                                      clear_valid_free,
    input logic                 [            DEST_W-1:0]             clear_dest_free,
    input logic                                                      cmd_valid_free,
    input atl_pkg::health_cmd_e                                      cmd_kind_free,
    input logic                 [            DEST_W-1:0]             cmd_dest_free,
    input logic                 [            DEST_W-1:0]             rd_dest_free,
    input logic                 [                   3:0][DEST_W-1:0] lookup_dest_free,
    input logic                                                      walk_done_valid_free,
    input logic                 [            DEST_W-1:0]             walk_done_dest_free,
    input atl_pkg::walk_kind_e                                       walk_done_kind_free,
    input logic                                                      marker_ready_free,
    input logic                                                      answer_valid_free,
    input logic                 [   atl_pkg::NODE_W-1:0]             answer_src_free,
    input logic                 [ atl_pkg::MARKER_W-1:0]             answer_num_free,
    input logic                 [atl_pkg::SESSION_W-1:0]             answer_session_free,
    input logic                                                      tick_free,
    input logic                                                      lp_block_free
);

  // Clock on alternate solver steps, inputs from flops
  atl_formal_clock u_clock (.clk(clk));

  logic              rst_n;
  atl_pkg::atl_cfg_t cfg;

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

  always_ff @(posedge clk) begin
    rst_n                <= !rst_free;
    cfg                  <= cfg_free;
    strike.strike_valid  <= strike_valid_free;
    strike.strike_dest   <= strike_dest_free;
    strike.clear_valid   <= clear_valid_free;
    strike.clear_dest    <= clear_dest_free;
    hcmd.cmd_valid       <= cmd_valid_free;
    hcmd.cmd_kind        <= cmd_kind_free;
    hcmd.cmd_dest        <= cmd_dest_free;
    hcmd.rd_dest         <= rd_dest_free;
    lookup0.dest         <= lookup_dest_free[0];
    lookup1.dest         <= lookup_dest_free[1];
    lookup2.dest         <= lookup_dest_free[2];
    lookup3.dest         <= lookup_dest_free[3];
    walk.done_valid      <= walk_done_valid_free;
    walk.done_dest       <= walk_done_dest_free;
    walk.done_kind       <= walk_done_kind_free;
    drain.marker_ready   <= marker_ready_free;
    drain.answer_valid   <= answer_valid_free;
    drain.answer_src     <= answer_src_free;
    drain.answer_num     <= answer_num_free;
    drain.answer_session <= answer_session_free;
    timebase.tick        <= tick_free;
    pwr.lp_block         <= lp_block_free;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  atl_health #(
      .NUM_DEST(NUM_DEST),
      .BANK_W  (BANK_W)
  ) u_health (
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
      .evt          (),
      .drain_dropped()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Names inside the health manager
  localparam int unsigned NUM_BANKS = NUM_DEST / BANK_W;

  logic [NUM_BANKS-1:0]             bank_clk;
  logic                             ctrl_apply;
  logic [   DEST_W-1:0]             ctrl_dest;
  logic                             clear_apply;
  logic [   DEST_W-1:0]             clear_dest;
  logic [          1:0]             strike_apply;
  logic [          1:0]             strike_fail;
  logic [          1:0][DEST_W-1:0] strike_dest;
  logic                             force_fail;
  logic                             report_take;
  logic [   DEST_W-1:0]             report_dest;
  logic                             release_request;
  logic [   DEST_W-1:0]             release_dest;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_clk[b] = u_health.g_bank[b].u_gate.clk_gated;
  end

  assign ctrl_apply      = u_health.ctrl_apply;
  assign ctrl_dest       = u_health.ctrl_dest;
  assign clear_apply     = u_health.clear_apply;
  assign clear_dest      = u_health.clear_dest_q;
  assign strike_apply    = u_health.strike_apply;
  assign strike_fail     = u_health.strike_fail;
  assign strike_dest     = u_health.strike_dest_q;
  assign force_fail      = u_health.force_fail;
  assign report_take     = u_health.report_take;
  assign report_dest     = u_health.report_offer;
  assign release_request = u_health.release_request;
  assign release_dest    = u_health.release_dest;

  // Writes per destination
  logic [NUM_DEST-1:0] write;

  for (genvar d = 0; d < NUM_DEST; d++) begin : g_dest
    localparam logic [DEST_W-1:0] D = DEST_W'(d);

    assign write[d] = !rst_n || (ctrl_apply && ctrl_dest == D) ||
        (clear_apply && clear_dest == D) ||
        ((strike_apply[0] || strike_fail[0]) && strike_dest[0] == D) ||
        ((strike_apply[1] || strike_fail[1]) && strike_dest[1] == D) ||
        (force_fail && hcmd.cmd_dest == D) || (report_take && report_dest == D) ||
        (release_request && release_dest == D) || (walk.done_valid && walk.done_dest == D);
  end

  atl_gate_check #(
      .NUM_ENTRIES(NUM_DEST),
      .GROUP_SIZE (BANK_W)
  ) u_dest_check (
      .clk      (clk),
      .write    (write),
      .group_clk(bank_clk)
  );

  // Lookup answers against the banks
  //
  // An answer seen after an edge must be the bank's state, after that same
  // edge, of the destination presented before it.
  localparam int unsigned NUM_LOOKUPS = 4;

  logic                                               lookup_past_valid = 1'b0;
  logic                 [NUM_LOOKUPS-1:0][DEST_W-1:0] lookup_presented;
  atl_pkg::dest_state_e [NUM_LOOKUPS-1:0]             lookup_state;

  assign lookup_state = {lookup3.state, lookup2.state, lookup1.state, lookup0.state};

  always_ff @(posedge clk) begin
    lookup_past_valid <= 1'b1;
    lookup_presented  <= {lookup3.dest, lookup2.dest, lookup1.dest, lookup0.dest};
  end

  for (genvar p = 0; p < NUM_LOOKUPS; p++) begin : g_lookup
    always @* begin
      if (lookup_past_valid) begin
        a_lookup_current : assert (lookup_state[p] == u_health.dest_state[lookup_presented[p]]);
      end
    end
  end

endmodule

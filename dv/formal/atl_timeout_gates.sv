// Gate proof of the timeout engine's walk flags, with the latch model of the clock gate
module atl_timeout_gates #(
    parameter  int unsigned NUM_TAGS     = 16,
    parameter  int unsigned NUM_DEST     = 4,
    parameter  int unsigned FLAG_GROUP_W = 4,
    localparam int unsigned TAG_W        = $clog2(NUM_TAGS),
    localparam int unsigned DEST_W       = $clog2(NUM_DEST)
) (
    input logic                                       clk,
    input logic                                       rst_free,
    input atl_pkg::atl_cfg_t                          cfg_free,
    input logic                                       alloc_valid_free,
    input logic                [           TAG_W-1:0] alloc_tag_free,
    input logic                                       alloc_write_free,
    input logic                [  atl_pkg::LEN_W-1:0] alloc_len_free,
    input logic                [          DEST_W-1:0] alloc_dest_free,
    input logic                [atl_pkg::CLASS_W-1:0] alloc_tclass_free,
    input logic                [        NUM_TAGS-1:0] live_free,
    input logic                [        NUM_TAGS-1:0] quarantined_free,
    input logic                                       any_live_free,
    input logic                                       any_quarantined_free,
    input logic                                       any_busy_free,
    input logic                                       abort_rd_accepted_free,
    input logic                                       abort_wr_accepted_free,
    input logic                                       walk_req_valid_free,
    input logic                [          DEST_W-1:0] walk_req_dest_free,
    input atl_pkg::walk_kind_e                        walk_req_kind_free
);

  // Clock on alternate solver steps, inputs from flops
  atl_formal_clock u_clock (.clk(clk));

  logic              rst_n;
  atl_pkg::atl_cfg_t cfg;

  atl_alloc_if #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST)
  ) alloc ();
  atl_tagstate_if #(.NUM_TAGS(NUM_TAGS)) tagstate ();
  atl_abort_if #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST)
  ) abort_rd ();
  atl_abort_if #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST)
  ) abort_wr ();
  atl_walk_if #(.NUM_DEST(NUM_DEST)) walk ();
  atl_tick_if timebase ();

  always_ff @(posedge clk) begin
    rst_n                    <= !rst_free;
    cfg                      <= cfg_free;
    alloc.valid              <= alloc_valid_free;
    alloc.tag                <= alloc_tag_free;
    alloc.write              <= alloc_write_free;
    alloc.len                <= alloc_len_free;
    alloc.dest               <= alloc_dest_free;
    alloc.tclass             <= alloc_tclass_free;
    tagstate.live            <= live_free;
    tagstate.quarantined     <= quarantined_free;
    tagstate.any_live        <= any_live_free;
    tagstate.any_quarantined <= any_quarantined_free;
    tagstate.any_busy        <= any_busy_free;
    abort_rd.accepted        <= abort_rd_accepted_free;
    abort_wr.accepted        <= abort_wr_accepted_free;
    walk.req_valid           <= walk_req_valid_free;
    walk.req_dest            <= walk_req_dest_free;
    walk.req_kind            <= walk_req_kind_free;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  atl_timeout #(
      .NUM_TAGS    (NUM_TAGS),
      .NUM_DEST    (NUM_DEST),
      .FLAG_GROUP_W(FLAG_GROUP_W)
  ) u_timeout (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .alloc   (alloc.timer),
      .tagstate(tagstate.client),
      .abort_rd(abort_rd.timer),
      .abort_wr(abort_wr.timer),
      .walk    (walk.timer),
      .timebase(timebase.timer),
      .evt     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Names inside the timeout engine
  localparam int unsigned NUM_FLAGS = 2 * NUM_DEST;
  localparam int unsigned NUM_FLAG_GROUPS = NUM_FLAGS / FLAG_GROUP_W;

  logic [NUM_FLAG_GROUPS-1:0] flag_clk;
  logic [      NUM_FLAGS-1:0] flag_set;
  logic [      NUM_FLAGS-1:0] flag_clear;

  for (genvar g = 0; g < NUM_FLAG_GROUPS; g++) begin : g_flag_group
    assign flag_clk[g] = u_timeout.g_flag_bank[g].u_gate.clk_gated;
  end

  assign flag_set   = u_timeout.flag_set;
  assign flag_clear = u_timeout.flag_clear;

  // Writes per flag
  logic [NUM_FLAGS-1:0] flag_write;

  assign flag_write = flag_set | flag_clear | {NUM_FLAGS{!rst_n}};

  atl_gate_check #(
      .NUM_ENTRIES(NUM_FLAGS),
      .GROUP_SIZE (FLAG_GROUP_W)
  ) u_flag_check (
      .clk      (clk),
      .write    (flag_write),
      .group_clk(flag_clk)
  );

endmodule

// Flat-port wrapper around atl_timeout for the unit testbench
module atl_timeout_tb #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned DEST_W = $clog2(NUM_DEST)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [                    15:0]       timebase_div,
    input  logic [atl_pkg::NUM_CLASSES-1:0][15:0] epoch_ticks,
    input  logic                                  alloc_valid,
    input  logic [               TAG_W-1:0]       alloc_tag,
    input  logic                                  alloc_write,
    input  logic [      atl_pkg::LEN_W-1:0]       alloc_len,
    input  logic [              DEST_W-1:0]       alloc_dest,
    input  logic [    atl_pkg::CLASS_W-1:0]       alloc_tclass,
    input  logic [            NUM_TAGS-1:0]       live,
    input  logic [            NUM_TAGS-1:0]       quarantined,
    output logic                                  rd_valid,
    output logic [               TAG_W-1:0]       rd_tag,
    output logic [                     1:0]       rd_kind,
    output logic                                  rd_write,
    output logic [      atl_pkg::LEN_W-1:0]       rd_len,
    output logic [              DEST_W-1:0]       rd_dest,
    input  logic                                  rd_accepted,
    output logic                                  wr_valid,
    output logic [               TAG_W-1:0]       wr_tag,
    output logic [                     1:0]       wr_kind,
    output logic                                  wr_write,
    output logic [      atl_pkg::LEN_W-1:0]       wr_len,
    output logic [              DEST_W-1:0]       wr_dest,
    input  logic                                  wr_accepted,
    input  logic                                  walk_req_valid,
    input  logic [              DEST_W-1:0]       walk_req_dest,
    input  logic                                  walk_req_kind,
    output logic                                  walk_done_valid,
    output logic [              DEST_W-1:0]       walk_done_dest,
    output logic                                  walk_done_kind,
    output logic                                  tick,
    output logic                                  timer_ram_rd_en,
    output logic                                  evt_zero
);

  atl_pkg::atl_cfg_t cfg;
  atl_pkg::atl_evt_t evt;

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

  // Configuration
  always_comb begin
    cfg              = '0;
    cfg.timebase_div = timebase_div;
    cfg.epoch_ticks  = epoch_ticks;
  end

  // Allocation, table side fields tied off
  assign alloc.free_valid         = 1'b0;
  assign alloc.free_tag           = '0;
  assign alloc.free_gen           = '0;
  assign alloc.all_quarantined    = 1'b0;
  assign alloc.valid              = alloc_valid;
  assign alloc.tag                = alloc_tag;
  assign alloc.gen                = '0;
  assign alloc.id                 = '0;
  assign alloc.write              = alloc_write;
  assign alloc.len                = alloc_len;
  assign alloc.dest               = alloc_dest;
  assign alloc.tclass             = alloc_tclass;
  assign alloc.prot               = '0;
  assign alloc.addr               = '0;

  // Tag state from the table model
  assign tagstate.live            = live;
  assign tagstate.quarantined     = quarantined;
  assign tagstate.any_live        = |live;
  assign tagstate.any_quarantined = |quarantined;
  assign tagstate.any_busy        = (|live) | (|quarantined);

  // Emission lanes
  assign rd_valid                 = abort_rd.valid;
  assign rd_tag                   = abort_rd.tag;
  assign rd_kind                  = abort_rd.kind;
  assign rd_write                 = abort_rd.write;
  assign rd_len                   = abort_rd.len;
  assign rd_dest                  = abort_rd.dest;
  assign abort_rd.accepted        = rd_accepted;
  assign wr_valid                 = abort_wr.valid;
  assign wr_tag                   = abort_wr.tag;
  assign wr_kind                  = abort_wr.kind;
  assign wr_write                 = abort_wr.write;
  assign wr_len                   = abort_wr.len;
  assign wr_dest                  = abort_wr.dest;
  assign abort_wr.accepted        = wr_accepted;

  // Walks
  assign walk.req_valid           = walk_req_valid;
  assign walk.req_dest            = walk_req_dest;
  assign walk.req_kind            = atl_pkg::walk_kind_e'(walk_req_kind);
  assign walk_done_valid          = walk.done_valid;
  assign walk_done_dest           = walk.done_dest;
  assign walk_done_kind           = walk.done_kind;

  assign tick                     = timebase.tick;
  assign timer_ram_rd_en          = u_dut.u_timer_ram.rd_en;
  assign evt_zero                 = (evt == '0);

  atl_timeout #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .alloc   (alloc),
      .tagstate(tagstate),
      .abort_rd(abort_rd),
      .abort_wr(abort_wr),
      .walk    (walk),
      .timebase(timebase),
      .evt     (evt)
  );

endmodule

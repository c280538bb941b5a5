// Gate proof of the completer slot flags, lists and drain trackers, with the
// latch model of the clock gate
module atl_completer_gates #(
    parameter  int unsigned NUM_SLOTS   = 4,
    parameter  int unsigned SLOT_GROUP  = 2,
    parameter  int unsigned ID_W        = 2,
    parameter  int unsigned ID_GROUP    = 2,
    parameter  int unsigned NUM_MARKERS = 2,
    parameter  int unsigned NUM_CHUNKS  = 2,
    localparam int unsigned SLOT_W      = $clog2(NUM_SLOTS),
    localparam int unsigned CHUNK_W     = $clog2(NUM_CHUNKS),
    localparam int unsigned NUM_IDS     = 1 << ID_W
) (
    input logic                                       clk,
    input logic                                       rst_free,
    input logic                                       alloc_free,
    input logic                                       r_accept_free,
    input logic                                       r_last_free,
    input logic                 [         SLOT_W-1:0] rd_slot_free,
    input logic                                       chunk_take_free,
    input logic                 [        CHUNK_W-1:0] chunk_new_free,
    input atl_pkg::rsp_status_e                       r_status_free,
    input logic                                       b_accept_free,
    input logic                 [         SLOT_W-1:0] wr_slot_free,
    input logic                                       sent_valid_free,
    input logic                 [         SLOT_W-1:0] sent_slot_free,
    input logic                                       fire_valid_free,
    input logic                 [         SLOT_W-1:0] fire_slot_free,
    input logic                                       append_write_free,
    input logic                 [           ID_W-1:0] append_id_free,
    input logic                 [           ID_W-1:0] rd_id_free,
    input logic                                       rd_pop_free,
    input logic                 [           ID_W-1:0] wr_id_free,
    input logic                                       wr_pop_free,
    input logic                 [atl_pkg::NODE_W-1:0] alloc_src_free,
    input logic                 [      NUM_SLOTS-1:0] unanswered_free,
    input logic                                       marker_valid_free,
    input atl_pkg::atl_hdr_t                          marker_hdr_free,
    input logic                                       answer_take_free
);

  // Clock on alternate solver steps, inputs from flops
  atl_formal_clock u_clock (.clk(clk));

  logic                                       rst_n;
  logic                                       alloc;
  logic                                       r_accept;
  logic                                       r_last;
  logic                 [         SLOT_W-1:0] rd_slot;
  logic                                       chunk_take;
  logic                 [        CHUNK_W-1:0] chunk_new;
  atl_pkg::rsp_status_e                       r_status;
  logic                                       b_accept;
  logic                 [         SLOT_W-1:0] wr_slot;
  logic                                       sent_valid;
  logic                 [         SLOT_W-1:0] sent_slot;
  logic                                       fire_valid;
  logic                 [         SLOT_W-1:0] fire_slot;
  logic                                       append_write;
  logic                 [           ID_W-1:0] append_id;
  logic                 [           ID_W-1:0] rd_id;
  logic                                       rd_pop;
  logic                 [           ID_W-1:0] wr_id;
  logic                                       wr_pop;
  logic                 [atl_pkg::NODE_W-1:0] alloc_src;
  logic                 [      NUM_SLOTS-1:0] unanswered;
  logic                                       marker_valid;
  atl_pkg::atl_hdr_t                          marker_hdr;
  logic                                       answer_take;

  always_ff @(posedge clk) begin
    rst_n        <= !rst_free;
    alloc        <= alloc_free;
    r_accept     <= r_accept_free;
    r_last       <= r_last_free;
    rd_slot      <= rd_slot_free;
    chunk_take   <= chunk_take_free;
    chunk_new    <= chunk_new_free;
    r_status     <= r_status_free;
    b_accept     <= b_accept_free;
    wr_slot      <= wr_slot_free;
    sent_valid   <= sent_valid_free;
    sent_slot    <= sent_slot_free;
    fire_valid   <= fire_valid_free;
    fire_slot    <= fire_slot_free;
    append_write <= append_write_free;
    append_id    <= append_id_free;
    rd_id        <= rd_id_free;
    rd_pop       <= rd_pop_free;
    wr_id        <= wr_id_free;
    wr_pop       <= wr_pop_free;
    alloc_src    <= alloc_src_free;
    unanswered   <= unanswered_free;
    marker_valid <= marker_valid_free;
    marker_hdr   <= marker_hdr_free;
    answer_take  <= answer_take_free;
  end

  // Units under proof, sharing the allocation as the completer does
  logic [SLOT_W-1:0] free_slot;

  /* verilator lint_off PINCONNECTEMPTY */
  atl_completer_slots #(
      .NUM_SLOTS (NUM_SLOTS),
      .NUM_CHUNKS(NUM_CHUNKS),
      .GROUP_SIZE(SLOT_GROUP)
  ) u_slots (
      .clk         (clk),
      .rst_n       (rst_n),
      .free_slot   (free_slot),
      .free_found  (),
      .alloc       (alloc),
      .r_accept    (r_accept),
      .r_last      (r_last),
      .rd_slot     (rd_slot),
      .chunk_take  (chunk_take),
      .chunk_new   (chunk_new),
      .r_status    (r_status),
      .rd_timed_out(),
      .rd_has_chunk(),
      .rd_chunk    (),
      .rd_beat     (),
      .rd_status   (),
      .b_accept    (b_accept),
      .wr_slot     (wr_slot),
      .wr_timed_out(),
      .sent_valid  (sent_valid),
      .sent_slot   (sent_slot),
      .fire_valid  (fire_valid),
      .fire_slot   (fire_slot),
      .busy        (),
      .waiting     (),
      .unanswered  ()
  );

  atl_completer_lists #(
      .NUM_SLOTS (NUM_SLOTS),
      .ID_W      (ID_W),
      .ID_GROUP  (ID_GROUP),
      .SLOT_GROUP(SLOT_GROUP)
  ) u_lists (
      .clk         (clk),
      .rst_n       (rst_n),
      .append_valid(alloc),
      .append_write(append_write),
      .append_id   (append_id),
      .append_slot (free_slot),
      .rd_id       (rd_id),
      .rd_pop      (rd_pop),
      .rd_head     (),
      .wr_id       (wr_id),
      .wr_pop      (wr_pop),
      .wr_head     ()
  );

  atl_completer_drain #(
      .NUM_SLOTS  (NUM_SLOTS),
      .NUM_MARKERS(NUM_MARKERS),
      .GROUP_SIZE (SLOT_GROUP)
  ) u_drain (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (alloc),
      .alloc_slot  (free_slot),
      .alloc_src   (alloc_src),
      .unanswered  (unanswered),
      .sent_valid  (sent_valid),
      .sent_slot   (sent_slot),
      .marker_room (),
      .marker_valid(marker_valid),
      .marker_hdr  (marker_hdr),
      .answer_valid(),
      .answer_hdr  (),
      .answer_take (answer_take),
      .open_any    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  localparam int unsigned NUM_SLOT_GROUPS = NUM_SLOTS / SLOT_GROUP;
  localparam int unsigned NUM_ID_GROUPS = NUM_IDS / ID_GROUP;

  // Names inside the units
  logic [NUM_SLOT_GROUPS-1:0] slot_clk;
  logic [NUM_SLOT_GROUPS-1:0] src_clk;
  logic [NUM_SLOT_GROUPS-1:0] link_clk;
  logic [  NUM_ID_GROUPS-1:0] id_clk       [2];
  logic [    NUM_MARKERS-1:0] tracker_clk;
  logic                       link_valid;
  logic [         SLOT_W-1:0] link_slot;
  logic [    NUM_MARKERS-1:0] tracker_take;
  logic [    NUM_MARKERS-1:0] tracker_open;

  for (genvar g = 0; g < NUM_SLOT_GROUPS; g++) begin : g_slot_group
    assign slot_clk[g] = u_slots.g_group[g].u_gate.clk_gated;
    assign src_clk[g]  = u_drain.u_src_bank.g_group[g].u_gate.clk_gated;
    assign link_clk[g] = u_lists.u_link_bank.g_group[g].u_gate.clk_gated;
  end

  for (genvar g = 0; g < NUM_ID_GROUPS; g++) begin : g_id_group
    assign id_clk[0][g] = u_lists.g_channel[0].g_id_group[g].u_gate.clk_gated;
    assign id_clk[1][g] = u_lists.g_channel[1].g_id_group[g].u_gate.clk_gated;
  end

  for (genvar m = 0; m < NUM_MARKERS; m++) begin : g_marker
    assign tracker_clk[m]  = u_drain.g_tracker[m].u_gate.clk_gated;
    assign tracker_take[m] = u_drain.g_tracker[m].take;
    assign tracker_open[m] = u_drain.open[m];
  end

  assign link_valid = u_lists.u_link_bank.we;
  assign link_slot  = u_lists.u_link_bank.waddr;

  // Writes per slot, ID and tracker
  logic [  NUM_SLOTS-1:0] slot_write;
  logic [  NUM_SLOTS-1:0] src_write;
  logic [  NUM_SLOTS-1:0] link_write;
  logic [    NUM_IDS-1:0] id_write      [2];
  logic [NUM_MARKERS-1:0] tracker_write;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    assign slot_write[s] = !rst_n || (alloc && free_slot == SLOT_W'(s)) ||
        (r_accept && rd_slot == SLOT_W'(s)) || (b_accept && wr_slot == SLOT_W'(s)) ||
        (sent_valid && sent_slot == SLOT_W'(s)) || (fire_valid && fire_slot == SLOT_W'(s));
    assign src_write[s] = alloc && free_slot == SLOT_W'(s);
    assign link_write[s] = link_valid && link_slot == SLOT_W'(s);
  end

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id
    assign id_write[0][id] = !rst_n || (rd_pop && rd_id == ID_W'(id)) ||
        (alloc && !append_write && append_id == ID_W'(id));
    assign id_write[1][id] = !rst_n || (wr_pop && wr_id == ID_W'(id)) ||
        (alloc && append_write && append_id == ID_W'(id));
  end

  assign tracker_write = tracker_take | (tracker_open & {NUM_MARKERS{sent_valid}});

  // Checks
  atl_gate_check #(
      .NUM_ENTRIES(NUM_SLOTS),
      .GROUP_SIZE (SLOT_GROUP)
  ) u_slot_check (
      .clk      (clk),
      .write    (slot_write),
      .group_clk(slot_clk)
  );

  atl_gate_check #(
      .NUM_ENTRIES(NUM_SLOTS),
      .GROUP_SIZE (SLOT_GROUP)
  ) u_src_check (
      .clk      (clk),
      .write    (src_write),
      .group_clk(src_clk)
  );

  atl_gate_check #(
      .NUM_ENTRIES(NUM_SLOTS),
      .GROUP_SIZE (SLOT_GROUP)
  ) u_link_check (
      .clk      (clk),
      .write    (link_write),
      .group_clk(link_clk)
  );

  for (genvar c = 0; c < 2; c++) begin : g_channel
    atl_gate_check #(
        .NUM_ENTRIES(NUM_IDS),
        .GROUP_SIZE (ID_GROUP)
    ) u_id_check (
        .clk      (clk),
        .write    (id_write[c]),
        .group_clk(id_clk[c])
    );
  end

  atl_gate_check #(
      .NUM_ENTRIES(NUM_MARKERS),
      .GROUP_SIZE (1)
  ) u_tracker_check (
      .clk      (clk),
      .write    (tracker_write),
      .group_clk(tracker_clk)
  );

endmodule

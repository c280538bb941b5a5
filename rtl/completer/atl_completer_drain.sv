// Drain markers open at the completer and the answers they are owed.
// A marker takes a tracker holding the set of slots from its source that had
// no response sent when it arrived. Each sent response clears its slot in
// every tracker, and a tracker whose set is empty asks to send its answer.
module atl_completer_drain #(
    parameter  int unsigned NUM_SLOTS    = atl_pkg::NUM_CPL_SLOTS,
    parameter  int unsigned NUM_MARKERS  = 4,
    parameter  int unsigned GROUP_SIZE   = (NUM_SLOTS < 32) ? NUM_SLOTS : 32,
    localparam int unsigned SLOT_W       = $clog2(NUM_SLOTS),
    localparam int unsigned MARKER_IDX_W = (NUM_MARKERS > 1) ? $clog2(NUM_MARKERS) : 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    alloc_valid,
    input  logic              [         SLOT_W-1:0] alloc_slot,
    input  logic              [atl_pkg::NODE_W-1:0] alloc_src,
    input  logic              [      NUM_SLOTS-1:0] unanswered,
    input  logic                                    sent_valid,
    input  logic              [         SLOT_W-1:0] sent_slot,
    output logic                                    marker_room,
    input  logic                                    marker_valid,
    input  atl_pkg::atl_hdr_t                       marker_hdr,
    output logic                                    answer_valid,
    output atl_pkg::atl_hdr_t                       answer_hdr,
    input  logic                                    answer_take,
    output logic                                    open_any
);

  import atl_pkg::*;

  // Marker fields that the answer returns. The inbound header carries no
  // destination, status or reserved bits, and a tracker keeping them would
  // hold flops that synthesis ties to zero.
  typedef struct packed {
    logic [MARKER_W-1:0]  marker;
    logic [CLASS_W-1:0]   tclass;
    logic [NODE_W-1:0]    src;
    logic [SESSION_W-1:0] session;
    logic [GEN_W-1:0]     gen;
    logic [HDR_TAG_W-1:0] tag;
  } marker_fields_t;

  logic           [   NUM_SLOTS-1:0][NODE_W-1:0] slot_src;
  logic           [   NUM_SLOTS-1:0]             sent_mask;
  logic           [   NUM_SLOTS-1:0]             source_match;

  logic           [ NUM_MARKERS-1:0]             open;
  logic           [   NUM_SLOTS-1:0]             waits              [NUM_MARKERS];
  marker_fields_t                                opened             [NUM_MARKERS];
  logic           [ NUM_MARKERS-1:0]             done;

  logic           [MARKER_IDX_W-1:0]             free_index;
  logic                                          free_found;
  logic           [MARKER_IDX_W-1:0]             answer_index;
  logic                                          answer_found;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          unused_marker_bits;
  assign unused_marker_bits = ^{
    marker_hdr.addr,
    marker_hdr.reserved,
    marker_hdr.prot,
    marker_hdr.status,
    marker_hdr.len,
    marker_hdr.dst,
    marker_hdr.mtype
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Source of every slot, in gated groups of slots
  atl_gated_bank #(
      .WIDTH     (NODE_W),
      .DEPTH     (NUM_SLOTS),
      .GROUP_SIZE(GROUP_SIZE)
  ) u_src_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (alloc_valid),
      .waddr(alloc_slot),
      .wdata(alloc_src),
      .q    (slot_src)
  );

  always_comb begin
    sent_mask = '0;
    sent_mask[sent_slot] = sent_valid;
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_match
    assign source_match[s] = (slot_src[s] == marker_hdr.src);
  end

  // Free tracker and ready answer, lowest index first
  always_comb begin
    free_index   = '0;
    free_found   = 1'b0;
    answer_index = '0;
    answer_found = 1'b0;
    for (int m = NUM_MARKERS - 1; m >= 0; m--) begin
      if (!open[m]) begin
        free_index = MARKER_IDX_W'(m);
        free_found = 1'b1;
      end
      if (done[m]) begin
        answer_index = MARKER_IDX_W'(m);
        answer_found = 1'b1;
      end
    end
  end

  // Own gate per tracker, as both the marker and every sent response write the wait set
  for (genvar m = 0; m < NUM_MARKERS; m++) begin : g_tracker
    logic take;
    logic clear;
    logic tracker_en;
    logic tracker_clk;

    assign done[m] = open[m] & ~(|waits[m]);
    assign take    = marker_valid && (free_index == MARKER_IDX_W'(m));
    assign clear   = answer_take && (answer_index == MARKER_IDX_W'(m));

    assign tracker_en = take | (open[m] & sent_valid);

    atl_clock_gate u_gate (
        .clk      (clk),
        .en       (tracker_en),
        .test_en  (1'b0),
        .clk_gated(tracker_clk)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open[m] <= 1'b0;
      end else if (take | clear) begin
        open[m] <= take;
      end
    end

    // A response sent in the marker's own cycle is already ahead of it
    logic           [NUM_SLOTS-1:0] waits_q;
    marker_fields_t                 hdr_q;

    always_ff @(posedge tracker_clk) begin
      if (take) begin
        waits_q <= unanswered & source_match & ~sent_mask;
        hdr_q <= '{
            marker: marker_hdr.marker,
            tclass: marker_hdr.tclass,
            src: marker_hdr.src,
            session: marker_hdr.session,
            gen: marker_hdr.gen,
            tag: marker_hdr.tag
        };
      end else if (open[m] && sent_valid) begin
        waits_q <= waits_q & ~sent_mask;
      end
    end

    assign waits[m]  = waits_q;
    assign opened[m] = hdr_q;
  end

  assign marker_room  = free_found;
  assign answer_valid = answer_found;
  assign open_any     = |open;

  // Answer header
  always_comb begin
    answer_hdr         = '0;
    answer_hdr.mtype   = MSG_DRAIN_ANSWER;
    answer_hdr.tag     = opened[answer_index].tag;
    answer_hdr.gen     = opened[answer_index].gen;
    answer_hdr.session = opened[answer_index].session;
    answer_hdr.tclass  = opened[answer_index].tclass;
    answer_hdr.marker  = opened[answer_index].marker;
    answer_hdr.dst     = opened[answer_index].src;
    answer_hdr.status  = RSP_OKAY;
  end

endmodule

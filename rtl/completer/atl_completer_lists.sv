// Per-ID read and write lists of completer slots, in local issue order.
// Local memory answers each ID in order per channel, so the head of a list is
// always the slot that the next R burst or B response belongs to. Heads, tails
// and links are kept in groups of IDs or slots, each behind its own clock gate.
module atl_completer_lists #(
    parameter  int unsigned NUM_SLOTS  = atl_pkg::NUM_CPL_SLOTS,
    parameter  int unsigned ID_W       = atl_pkg::AXI_ID_W,
    parameter  int unsigned ID_GROUP   = ((1 << ID_W) < 32) ? (1 << ID_W) : 32,
    parameter  int unsigned SLOT_GROUP = (NUM_SLOTS < 32) ? NUM_SLOTS : 32,
    localparam int unsigned SLOT_W     = $clog2(NUM_SLOTS),
    localparam int unsigned NUM_IDS    = 1 << ID_W
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              append_valid,
    input  logic              append_write,
    input  logic [  ID_W-1:0] append_id,
    input  logic [SLOT_W-1:0] append_slot,
    input  logic [  ID_W-1:0] rd_id,
    input  logic              rd_pop,
    output logic [SLOT_W-1:0] rd_head,
    input  logic [  ID_W-1:0] wr_id,
    input  logic              wr_pop,
    output logic [SLOT_W-1:0] wr_head
);

  localparam int unsigned CH_RD = 0;
  localparam int unsigned CH_WR = 1;

  localparam int unsigned NUM_ID_GROUPS = NUM_IDS / ID_GROUP;
  localparam int unsigned ID_GROUP_W = $clog2(ID_GROUP);

  logic [   SLOT_W-1:0]             head      [2] [NUM_IDS];
  logic [   SLOT_W-1:0]             tail      [2] [NUM_IDS];
  logic [  NUM_IDS-1:0]             nonempty  [2];
  logic [NUM_SLOTS-1:0][SLOT_W-1:0] next_slot;

  logic [     ID_W-1:0]             pop_id    [2];
  logic                             pop       [2];
  logic                             append    [2];

  assign pop_id[CH_RD] = rd_id;
  assign pop_id[CH_WR] = wr_id;
  assign pop[CH_RD]    = rd_pop;
  assign pop[CH_WR]    = wr_pop;
  assign append[CH_RD] = append_valid & ~append_write;
  assign append[CH_WR] = append_valid & append_write;

  assign rd_head       = head[CH_RD][rd_id];
  assign wr_head       = head[CH_WR][wr_id];

  // Links between slots. A slot sits in one list at a time. The tail of an
  // empty list is stale and may name a slot of another list, so it is not
  // written through.
  logic              link_valid;
  logic [SLOT_W-1:0] link_slot;

  assign link_valid = append_valid && nonempty[append_write][append_id];
  assign link_slot  = tail[append_write][append_id];

  atl_gated_bank #(
      .WIDTH     (SLOT_W),
      .DEPTH     (NUM_SLOTS),
      .GROUP_SIZE(SLOT_GROUP)
  ) u_link_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (link_valid),
      .waddr(link_slot),
      .wdata(append_slot),
      .q    (next_slot)
  );

  for (genvar c = 0; c < 2; c++) begin : g_channel
    logic              pop_single;
    logic [SLOT_W-1:0] pop_head;
    logic [SLOT_W-1:0] pop_next;

    assign pop_head   = head[c][pop_id[c]];
    assign pop_single = pop_head == tail[c][pop_id[c]];
    assign pop_next   = next_slot[pop_head];

    // Head, tail and flag of an ID share a gate, as both an append and a pop write them
    for (genvar g = 0; g < NUM_ID_GROUPS; g++) begin : g_id_group
      logic group_en;
      logic group_clk;

      // Reset clears the nonempty flags, so it needs the clock too
      assign group_en = !rst_n ||
          (pop[c] && ((pop_id[c] >> ID_GROUP_W) == ID_W'(g))) ||
          (append[c] && ((append_id >> ID_GROUP_W) == ID_W'(g)));

      atl_clock_gate u_gate (
          .clk      (clk),
          .en       (group_en),
          .test_en  (1'b0),
          .clk_gated(group_clk)
      );

      for (genvar i = 0; i < ID_GROUP; i++) begin : g_id
        localparam int unsigned ID = g * ID_GROUP + i;

        logic              pop_here;
        logic              append_here;
        logic              nonempty_q;
        logic [SLOT_W-1:0] head_q;
        logic [SLOT_W-1:0] tail_q;

        assign pop_here    = pop[c] && (pop_id[c] == ID_W'(ID));
        assign append_here = append[c] && (append_id == ID_W'(ID));

        always_ff @(posedge group_clk) begin
          if (!rst_n) begin
            nonempty_q <= 1'b0;
          end else if (append_here) begin
            nonempty_q <= 1'b1;
          end else if (pop_here && pop_single) begin
            nonempty_q <= 1'b0;
          end
        end

        // An append to a list that empties in the same cycle starts it afresh
        always_ff @(posedge group_clk) begin
          if (append_here && (!nonempty_q || (pop_here && pop_single))) begin
            head_q <= append_slot;
          end else if (pop_here && !pop_single) begin
            head_q <= pop_next;
          end
          if (append_here) begin
            tail_q <= append_slot;
          end
        end

        assign nonempty[c][ID] = nonempty_q;
        assign head[c][ID]     = head_q;
        assign tail[c][ID]     = tail_q;
      end
    end
  end

endmodule

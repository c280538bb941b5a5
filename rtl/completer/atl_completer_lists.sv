// Per-ID read and write lists of completer slots, in local issue order.
// Local memory answers each ID in order per channel, so the head of a list is
// always the slot that the next R burst or B response belongs to.
module atl_completer_lists #(
    parameter  int unsigned NUM_SLOTS = atl_pkg::NUM_CPL_SLOTS,
    parameter  int unsigned ID_W      = atl_pkg::AXI_ID_W,
    localparam int unsigned SLOT_W    = $clog2(NUM_SLOTS),
    localparam int unsigned NUM_IDS   = 1 << ID_W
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

  logic [ SLOT_W-1:0] head     [        2] [NUM_IDS];
  logic [ SLOT_W-1:0] tail     [        2] [NUM_IDS];
  logic [NUM_IDS-1:0] nonempty [        2];
  logic [ SLOT_W-1:0] next_slot[NUM_SLOTS];

  logic [   ID_W-1:0] pop_id   [        2];
  logic               pop      [        2];
  logic               append   [        2];

  assign pop_id[CH_RD] = rd_id;
  assign pop_id[CH_WR] = wr_id;
  assign pop[CH_RD]    = rd_pop;
  assign pop[CH_WR]    = wr_pop;
  assign append[CH_RD] = append_valid & ~append_write;
  assign append[CH_WR] = append_valid & append_write;

  assign rd_head       = head[CH_RD][rd_id];
  assign wr_head       = head[CH_WR][wr_id];

  // Links between slots; a slot sits in one list at a time. The tail of an
  // empty list is stale and may name a slot of another list, so it is not
  // written through.
  always_ff @(posedge clk) begin
    if (append_valid && nonempty[append_write][append_id]) begin
      next_slot[tail[append_write][append_id]] <= append_slot;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_channel
    logic              pop_single;
    logic              same_id;
    logic [SLOT_W-1:0] pop_head;

    assign pop_head   = head[c][pop_id[c]];
    assign pop_single = pop_head == tail[c][pop_id[c]];
    assign same_id    = append[c] && pop[c] && (append_id == pop_id[c]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        nonempty[c] <= '0;
      end else begin
        if (pop[c] && pop_single && !same_id) begin
          nonempty[c][pop_id[c]] <= 1'b0;
        end
        if (append[c]) begin
          nonempty[c][append_id] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (pop[c] && !(same_id && pop_single)) begin
        head[c][pop_id[c]] <= next_slot[pop_head];
      end
      if (append[c]) begin
        tail[c][append_id] <= append_slot;
        if (!nonempty[c][append_id] || (same_id && pop_single)) begin
          head[c][append_id] <= append_slot;
        end
      end
    end
  end

endmodule

// Completer slot state: the free-slot search, the flags of every slot, and the
// lookups for the slots that the next R beat and B response belong to. The
// flags sit in groups of slots, and each group is clocked through its own gate
// that opens only in cycles that touch one of its slots.
module atl_completer_slots #(
    parameter  int unsigned NUM_SLOTS  = atl_pkg::NUM_CPL_SLOTS,
    parameter  int unsigned NUM_CHUNKS = 16,
    parameter  int unsigned GROUP_SIZE = (NUM_SLOTS < 32) ? NUM_SLOTS : 32,
    localparam int unsigned SLOT_W     = $clog2(NUM_SLOTS),
    localparam int unsigned CHUNK_W    = $clog2(NUM_CHUNKS)
) (
    input logic clk,
    input logic rst_n,

    output logic [SLOT_W-1:0] free_slot,
    output logic              free_found,
    input  logic              alloc,

    input  logic                                      r_accept,
    input  logic                                      r_last,
    input  logic                 [        SLOT_W-1:0] rd_slot,
    input  logic                                      chunk_take,
    input  logic                 [       CHUNK_W-1:0] chunk_new,
    input  atl_pkg::rsp_status_e                      r_status,
    output logic                                      rd_timed_out,
    output logic                                      rd_has_chunk,
    output logic                 [       CHUNK_W-1:0] rd_chunk,
    output logic                 [atl_pkg::LEN_W-1:0] rd_beat,
    output atl_pkg::rsp_status_e                      rd_status,

    input  logic              b_accept,
    input  logic [SLOT_W-1:0] wr_slot,
    output logic              wr_timed_out,

    input logic              sent_valid,
    input logic [SLOT_W-1:0] sent_slot,
    input logic              fire_valid,
    input logic [SLOT_W-1:0] fire_slot,

    output logic [NUM_SLOTS-1:0] busy,
    output logic [NUM_SLOTS-1:0] waiting,
    output logic [NUM_SLOTS-1:0] unanswered
);

  import atl_pkg::*;

  localparam int unsigned NUM_GROUPS = NUM_SLOTS / GROUP_SIZE;
  localparam int unsigned GROUP_W = $clog2(GROUP_SIZE);

  logic        [NUM_SLOTS-1:0] queued;
  logic        [NUM_SLOTS-1:0] sent;
  logic        [NUM_SLOTS-1:0] timed_out;
  logic        [NUM_SLOTS-1:0] has_chunk;
  logic        [  CHUNK_W-1:0] slot_chunk [NUM_SLOTS];
  logic        [    LEN_W-1:0] slot_beat  [NUM_SLOTS];
  rsp_status_e                 slot_status[NUM_SLOTS];

  // Free slot, picked a cycle ahead
  //
  // The slot for the next allocation is held in a register, so the slot
  // decoders and the timer and drain writes start from a flop rather than from
  // a search over every slot. The search skips the held slot, and only an
  // allocation makes a slot busy, so its pick is still free in the next cycle.
  //
  // The search runs in two levels, the first open slot of every group of
  // SEARCH_SIZE slots and then the first group that has one. Written as one
  // loop over all slots, synthesis builds a priority chain through every slot,
  // which misses the clock at 256 slots.
  localparam int unsigned SEARCH_SIZE = (NUM_SLOTS < 16) ? NUM_SLOTS : 16;
  localparam int unsigned NUM_SEARCH = NUM_SLOTS / SEARCH_SIZE;
  localparam int unsigned SEARCH_W = (SEARCH_SIZE > 1) ? $clog2(SEARCH_SIZE) : 1;

  logic [ NUM_SLOTS-1:0]               open;
  logic [NUM_SEARCH-1:0]               search_found;
  logic [NUM_SEARCH-1:0][SEARCH_W-1:0] search_first;
  logic [    SLOT_W-1:0]               next_slot;
  logic                                next_found;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      open[s] = !busy[s] && !(free_found && (free_slot == SLOT_W'(s)));
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_SEARCH; g++) begin
      search_found[g] = 1'b0;
      search_first[g] = '0;
      for (int i = SEARCH_SIZE - 1; i >= 0; i--) begin
        if (open[g*SEARCH_SIZE+i]) begin
          search_found[g] = 1'b1;
          search_first[g] = SEARCH_W'(i);
        end
      end
    end

    next_slot  = '0;
    next_found = 1'b0;
    for (int g = NUM_SEARCH - 1; g >= 0; g--) begin
      if (search_found[g]) begin
        next_slot  = SLOT_W'(g * SEARCH_SIZE) | SLOT_W'(search_first[g]);
        next_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_slot  <= '0;
      free_found <= 1'b1;
    end else if (alloc || !free_found) begin
      free_slot  <= next_slot;
      free_found <= next_found;
    end
  end

  // Head lookups
  assign rd_timed_out = timed_out[rd_slot];
  assign rd_has_chunk = has_chunk[rd_slot];
  assign rd_chunk     = slot_chunk[rd_slot];
  assign rd_beat      = slot_beat[rd_slot];
  assign rd_status    = slot_status[rd_slot];
  assign wr_timed_out = timed_out[wr_slot];

  assign waiting      = busy & ~queued;
  assign unanswered   = busy & ~sent;

  // Slot flags share one gate per group, as five ports write them
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic group_en;
    logic group_clk;

    // Any slot of the group written this cycle; reset needs the clock too
    always_comb begin
      group_en = !rst_n;
      if (NUM_GROUPS > 1) begin
        group_en = group_en
            || (alloc      && (free_slot >> GROUP_W) == SLOT_W'(g))
            || (r_accept   && (rd_slot   >> GROUP_W) == SLOT_W'(g))
            || (b_accept   && (wr_slot   >> GROUP_W) == SLOT_W'(g))
            || (sent_valid && (sent_slot >> GROUP_W) == SLOT_W'(g))
            || (fire_valid && (fire_slot >> GROUP_W) == SLOT_W'(g));
      end else begin
        group_en = group_en || alloc || r_accept || b_accept || sent_valid || fire_valid;
      end
    end

    atl_clock_gate u_gate (
        .clk      (clk),
        .en       (group_en),
        .test_en  (1'b0),
        .clk_gated(group_clk)
    );

    for (genvar i = 0; i < GROUP_SIZE; i++) begin : g_slot
      localparam int unsigned S = g * GROUP_SIZE + i;

      logic                      take;
      logic                      r_here;
      logic                      r_end;
      logic                      b_end;
      logic                      late_end;
      logic                      send_here;
      logic                      fire_here;
      logic                      release_slot;

      logic                      busy_q;
      logic                      queued_q;
      logic                      sent_q;
      logic                      mem_done_q;
      logic                      timed_out_q;
      logic                      has_chunk_q;
      logic        [CHUNK_W-1:0] chunk_q;
      logic        [  LEN_W-1:0] beat_q;
      rsp_status_e               status_q;

      assign take = alloc && (free_slot == SLOT_W'(S));
      assign r_here = r_accept && (rd_slot == SLOT_W'(S));
      assign r_end = r_here && r_last;
      assign b_end = b_accept && (wr_slot == SLOT_W'(S));
      assign late_end = (r_end | b_end) & timed_out_q;
      assign send_here = sent_valid && (sent_slot == SLOT_W'(S));
      assign fire_here = fire_valid && (fire_slot == SLOT_W'(S));
      assign release_slot = (send_here & (mem_done_q | late_end)) |
          (late_end & (sent_q | send_here));

      always_ff @(posedge group_clk) begin
        if (!rst_n) begin
          busy_q <= 1'b0;
        end else if (take | release_slot) begin
          busy_q <= take;
        end
      end

      always_ff @(posedge group_clk) begin
        if (take) begin
          queued_q    <= 1'b0;
          sent_q      <= 1'b0;
          mem_done_q  <= 1'b0;
          timed_out_q <= 1'b0;
        end else begin
          if (r_end | b_end | fire_here) begin
            queued_q <= 1'b1;
          end
          if (send_here) begin
            sent_q <= 1'b1;
          end
          if (r_end | b_end) begin
            mem_done_q <= 1'b1;
          end
          if (fire_here) begin
            timed_out_q <= 1'b1;
          end
        end
      end

      always_ff @(posedge group_clk) begin
        if (!rst_n) begin
          has_chunk_q <= 1'b0;
        end else if (take | (chunk_take & r_here) | (r_end & timed_out_q & has_chunk_q)) begin
          has_chunk_q <= chunk_take & r_here;
        end
      end

      always_ff @(posedge group_clk) begin
        if (take) begin
          beat_q   <= '0;
          status_q <= RSP_OKAY;
        end else if (r_here) begin
          beat_q   <= beat_q + 1'b1;
          status_q <= r_status;
        end
        if (chunk_take & r_here) begin
          chunk_q <= chunk_new;
        end
      end

      assign busy[S]        = busy_q;
      assign queued[S]      = queued_q;
      assign sent[S]        = sent_q;
      assign timed_out[S]   = timed_out_q;
      assign has_chunk[S]   = has_chunk_q;
      assign slot_chunk[S]  = chunk_q;
      assign slot_beat[S]   = beat_q;
      assign slot_status[S] = status_q;
    end
  end

endmodule

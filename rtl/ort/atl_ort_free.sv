// Tag free list: release set, round-robin push into a RAM FIFO, the
// reset-time counter that hands out every tag once before the FIFO is used,
// and a head register in front of both.
// Several tags can become idle in one cycle, so releases first set a bit per
// tag; one set bit per cycle is then pushed into the FIFO.
module atl_ort_free #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_RELEASE = 5,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [NUM_RELEASE-1:0]            release_valid,
    input  logic [NUM_RELEASE-1:0][TAG_W-1:0] release_tag,
    output logic                              head_valid,
    output logic [      TAG_W-1:0]            head_tag,
    input  logic                              pop,
    output logic                              release_busy,
    output logic                              push_valid,
    output logic                              push_ready,
    output logic [      TAG_W-1:0]            push_tag,
    output logic [        TAG_W:0]            free_count
);

  localparam int unsigned GROUP_TAGS = (NUM_TAGS < 32) ? NUM_TAGS : 32;
  localparam int unsigned NUM_GROUPS = NUM_TAGS / GROUP_TAGS;
  localparam int unsigned GROUP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned SLOT_W = $clog2(GROUP_TAGS);
  localparam int unsigned COUNT_W = TAG_W + 1;
  localparam int unsigned FIFO_COUNT_W = $clog2(NUM_TAGS + 3);

  // Lowest set bit as a one-hot vector, each bit against an OR of the bits below it
  function automatic logic [GROUP_TAGS-1:0] lowest_slot(input logic [GROUP_TAGS-1:0] bits);
    for (int i = 0; i < GROUP_TAGS; i++) begin
      lowest_slot[i] = bits[i] && !(|(bits & ((GROUP_TAGS'(1) << i) - 1'b1)));
    end
  endfunction

  function automatic logic [NUM_GROUPS-1:0] lowest_group(input logic [NUM_GROUPS-1:0] bits);
    for (int i = 0; i < NUM_GROUPS; i++) begin
      lowest_group[i] = bits[i] && !(|(bits & ((NUM_GROUPS'(1) << i) - 1'b1)));
    end
  endfunction

  function automatic logic [SLOT_W-1:0] slot_index(input logic [GROUP_TAGS-1:0] onehot);
    slot_index = '0;
    for (int i = 0; i < GROUP_TAGS; i++) begin
      if (onehot[i]) begin
        slot_index |= SLOT_W'(i);
      end
    end
  endfunction

  function automatic logic [GROUP_W-1:0] group_index(input logic [NUM_GROUPS-1:0] onehot);
    group_index = '0;
    for (int i = 0; i < NUM_GROUPS; i++) begin
      if (onehot[i]) begin
        group_index |= GROUP_W'(i);
      end
    end
  endfunction

  // Release set
  logic [NUM_TAGS-1:0] pending_q;
  logic [NUM_TAGS-1:0] pending_set;
  logic [NUM_TAGS-1:0] pending_clear;
  logic                pending_we;

  always_comb begin
    pending_set = '0;
    for (int port = 0; port < NUM_RELEASE; port++) begin
      if (release_valid[port]) begin
        pending_set |= NUM_TAGS'(1) << release_tag[port];
      end
    end
  end

  // Round-robin pick, over groups of tags and first set bit inside the group
  //
  // The pick stays one-hot up to the clear of the pending set, because an
  // encode to a tag and a decode back made the loop through pending_q miss the
  // clock. The binary tag is only built for the FIFO and the group pointer.
  logic [NUM_GROUPS-1:0] group_any;
  logic [NUM_GROUPS-1:0] group_upper;
  logic [NUM_GROUPS-1:0] group_lower_mask;
  logic [NUM_GROUPS-1:0] group_pick;
  logic [   GROUP_W-1:0] group_ptr_q;
  logic [   GROUP_W-1:0] pick_group;
  logic [GROUP_TAGS-1:0] group_bits;
  logic [GROUP_TAGS-1:0] slot_pick;
  logic                  push_take;
  logic                  fifo_in_ready;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    assign group_any[group] = |pending_q[group*GROUP_TAGS+:GROUP_TAGS];
  end

  assign group_lower_mask = (NUM_GROUPS'(1) << group_ptr_q) - 1'b1;
  assign group_upper      = group_any & ~group_lower_mask;
  assign group_pick       = (|group_upper) ? lowest_group(group_upper) : lowest_group(group_any);

  always_comb begin
    group_bits = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (group_pick[group]) begin
        group_bits |= pending_q[group*GROUP_TAGS+:GROUP_TAGS];
      end
    end
  end

  assign slot_pick  = lowest_slot(group_bits);
  assign pick_group = group_index(group_pick);

  assign push_valid = |group_any;
  assign push_tag   = TAG_W'(pick_group) * TAG_W'(GROUP_TAGS) + TAG_W'(slot_index(slot_pick));
  assign push_take  = push_valid && fifo_in_ready;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_clear
    assign pending_clear[group*GROUP_TAGS+:GROUP_TAGS] =
        (push_take && group_pick[group]) ? slot_pick : '0;
  end

  // Enable from the release valids, not from the decoded set. Synthesis cannot
  // see that a decoded tag is never zero and built a 512-input OR on the late
  // release path.
  assign pending_we = (|release_valid) || push_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q   <= '0;
      group_ptr_q <= '0;
    end else begin
      if (pending_we) begin
        pending_q <= (pending_q & ~pending_clear) | pending_set;
      end
      if (push_take) begin
        group_ptr_q <= (pick_group == GROUP_W'(NUM_GROUPS - 1)) ? '0 : pick_group + 1'b1;
      end
    end
  end

  assign release_busy = push_valid;
  assign push_ready   = fifo_in_ready;

  // Free FIFO behind the reset-time counter
  logic [     COUNT_W-1:0] init_count_q;
  logic                    init_active;
  logic                    fifo_out_valid;
  logic [       TAG_W-1:0] fifo_out_tag;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic                    head_load;

  assign head_load = pop || !head_valid;

  atl_fifo_ram #(
      .DEPTH(NUM_TAGS),
      .WIDTH(TAG_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (fifo_in_ready),
      .in_data  (push_tag),
      .out_valid(fifo_out_valid),
      .out_ready(head_load && !init_active),
      .out_data (fifo_out_tag),
      .count    (fifo_count)
  );

  // Head register
  //
  // The head tag selects the generation read and feeds allocation across the
  // block, so it comes straight from flops rather than from a select between
  // the counter and the FIFO. Reset leaves tag 0 in the head and the counter
  // at 1. The init flag has a flop of its own for the same reason.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_count_q <= COUNT_W'(1);
      init_active  <= 1'b1;
      head_valid   <= 1'b1;
      head_tag     <= '0;
    end else if (head_load) begin
      head_valid <= init_active || fifo_out_valid;
      if (init_active) begin
        init_count_q <= init_count_q + 1'b1;
        init_active  <= (init_count_q != COUNT_W'(NUM_TAGS - 1));
        head_tag     <= init_count_q[TAG_W-1:0];
      end else if (fifo_out_valid) begin
        head_tag <= fifo_out_tag;
      end
    end
  end

  // Tags ready to hand out, for status only
  assign free_count = (COUNT_W'(NUM_TAGS) - init_count_q) + COUNT_W'(fifo_count) +
      COUNT_W'(head_valid);

endmodule

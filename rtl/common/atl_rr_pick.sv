// Two-stage round-robin pick of one set bit out of a wide request vector
module atl_rr_pick #(
    parameter int unsigned WIDTH = 512,
    parameter int unsigned GROUP_W = 8,
    localparam int unsigned NUM_GROUPS = WIDTH / GROUP_W,
    localparam int unsigned GROUP_IDX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1,
    localparam int unsigned BIT_IDX_W = (GROUP_W > 1) ? $clog2(GROUP_W) : 1,
    localparam int unsigned INDEX_W = $clog2(WIDTH)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  WIDTH-1:0] request,
    output logic               offer_valid,
    output logic [INDEX_W-1:0] offer_index
);

  logic [ NUM_GROUPS-1:0] group_any;
  logic [ NUM_GROUPS-1:0] group_upper;
  logic [GROUP_IDX_W-1:0] group_pointer;
  logic [GROUP_IDX_W-1:0] group_pick;
  logic                   group_found;
  logic                   group_valid_q;
  logic [GROUP_IDX_W-1:0] group_q;
  logic [    GROUP_W-1:0] group_bits;
  logic [  BIT_IDX_W-1:0] bit_pick;
  logic                   bit_found;

  // Stage A: rotating pick of a non-empty group
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    assign group_any[g] = |request[g*GROUP_W+:GROUP_W];
  end

  assign group_upper = group_any & ({NUM_GROUPS{1'b1}} << group_pointer);

  always_comb begin
    group_found = |group_any;
    group_pick  = '0;
    if (|group_upper) begin
      for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
        if (group_upper[g]) begin
          group_pick = GROUP_IDX_W'(g);
        end
      end
    end else begin
      for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
        if (group_any[g]) begin
          group_pick = GROUP_IDX_W'(g);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
      group_q       <= '0;
      group_pointer <= '0;
    end else if (group_found || group_valid_q) begin
      group_valid_q <= group_found;
      if (group_found) begin
        group_q       <= group_pick;
        group_pointer <= group_pick + 1'b1;
      end
    end
  end

  // Stage B: lowest set bit of the group, looked up in the current vector
  //
  // Where NUM_GROUPS is no power of two, the group is read from a table padded
  // with empty groups, so a group index past the last group selects nothing.
  if (NUM_GROUPS == 2 ** GROUP_IDX_W) begin : g_group_read
    assign group_bits = request[group_q*GROUP_W+:GROUP_W];
  end else begin : g_group_read_padded
    logic [GROUP_W-1:0] group_words[2**GROUP_IDX_W];

    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_word
      assign group_words[g] = request[g*GROUP_W+:GROUP_W];
    end

    for (genvar g = NUM_GROUPS; g < 2 ** GROUP_IDX_W; g++) begin : g_pad
      assign group_words[g] = '0;
    end

    assign group_bits = group_words[group_q];
  end

  always_comb begin
    bit_found = |group_bits;
    bit_pick  = '0;
    for (int b = GROUP_W - 1; b >= 0; b--) begin
      if (group_bits[b]) begin
        bit_pick = BIT_IDX_W'(b);
      end
    end
  end

  assign offer_valid = group_valid_q & bit_found;

  if (GROUP_W > 1) begin : g_index
    assign offer_index = {group_q, bit_pick};
  end else begin : g_index_single
    assign offer_index = group_q;
  end

endmodule

// Gate check shared by the gate proofs: a write at a clock edge needs its group's gated clock
module atl_gate_check #(
    parameter  int unsigned NUM_ENTRIES = 2,
    parameter  int unsigned GROUP_SIZE  = 1,
    localparam int unsigned NUM_GROUPS  = (NUM_ENTRIES + GROUP_SIZE - 1) / GROUP_SIZE
) (
    input logic                   clk,
    input logic [NUM_ENTRIES-1:0] write,
    input logic [ NUM_GROUPS-1:0] group_clk
);

  logic                   past_valid = 1'b0;
  logic [NUM_ENTRIES-1:0] past_write;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_write <= write;
  end

  // The gated clocks are high in the half cycle after an edge only where the
  // latch held the enable through it, so a write whose group gate stayed shut
  // shows here as a low group clock.
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    always @* begin
      if (past_valid && clk && past_write[e]) begin
        a_write_gated : assert (group_clk[e/GROUP_SIZE]);
      end
    end
  end

endmodule

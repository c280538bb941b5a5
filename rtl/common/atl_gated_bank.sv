// Flop array with one write port, clocked in groups through clock gates.
// The gate of a group of GROUP_SIZE entries opens only in a cycle that writes
// one of them, and with RESET also during reset, which loads RESET_VALUE into
// every entry. Without RESET the entries are plain storage. A DEPTH that is not
// a multiple of GROUP_SIZE leaves a smaller last group.
module atl_gated_bank #(
    parameter  int unsigned             WIDTH       = 1,
    parameter  int unsigned             DEPTH       = 2,
    parameter  int unsigned             GROUP_SIZE  = 1,
    parameter  bit                      RESET       = 1'b0,
    parameter  logic        [WIDTH-1:0] RESET_VALUE = '0,
    localparam int unsigned             ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                         clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // Unused without RESET
    input  logic                         rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         we,
    input  logic [ADDR_W-1:0]            waddr,
    input  logic [ WIDTH-1:0]            wdata,
    output logic [ DEPTH-1:0][WIDTH-1:0] q
);

  localparam int unsigned NUM_GROUPS = (DEPTH + GROUP_SIZE - 1) / GROUP_SIZE;

  logic                  reset_load;
  logic [NUM_GROUPS-1:0] group_write;
  logic [NUM_GROUPS-1:0] group_en;

  assign reset_load = RESET && !rst_n;

  // Group enables
  //
  // A group is selected by comparing the address with its first and last
  // entry, so the enable never goes through the entry decode.
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_write[g] = we && (int'(waddr) >= g * GROUP_SIZE) &&
          (int'(waddr) < (g + 1) * GROUP_SIZE) && (int'(waddr) < DEPTH);
    end
  end

  assign group_en = group_write | {NUM_GROUPS{reset_load}};

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int unsigned FIRST = g * GROUP_SIZE;
    localparam int unsigned LAST = ((g + 1) * GROUP_SIZE < DEPTH) ? (g + 1) * GROUP_SIZE : DEPTH;

    logic group_clk;

    atl_clock_gate u_gate (
        .clk      (clk),
        .en       (group_en[g]),
        .test_en  (1'b0),
        .clk_gated(group_clk)
    );

    for (genvar i = FIRST; i < LAST; i++) begin : g_entry
      logic             entry_write;
      logic [WIDTH-1:0] entry_q;

      assign entry_write = we && (waddr == ADDR_W'(i));

      if (RESET) begin : g_reset
        always_ff @(posedge group_clk) begin
          if (!rst_n) begin
            entry_q <= RESET_VALUE;
          end else if (entry_write) begin
            entry_q <= wdata;
          end
        end
      end else begin : g_storage
        always_ff @(posedge group_clk) begin
          if (entry_write) begin
            entry_q <= wdata;
          end
        end
      end

      assign q[i] = entry_q;
    end
  end

endmodule

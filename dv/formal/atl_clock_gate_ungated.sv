// Clock gate for the unit proofs, with the clock passed straight through so the
// solver needs one global clock. The gate proofs keep the latch model and check
// the enables on their own.
module atl_clock_gate (
    input  logic clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic en,
    input  logic test_en,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic clk_gated
);

  assign clk_gated = clk;

endmodule

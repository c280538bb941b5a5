// Clock gate for the proofs, with the clock passed straight through. Every
// register behind a gate in the table also has its own enable, so the gate only
// saves power, and the solver needs one global clock.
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

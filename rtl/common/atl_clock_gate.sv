// Latch-based clock gate; synthesis replaces it with the library's integrated cell
module atl_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic clk_gated
);

  logic en_latched;

  always_latch begin
    if (!clk) begin
      en_latched = en | test_en;
    end
  end

  assign clk_gated = clk & en_latched;

endmodule

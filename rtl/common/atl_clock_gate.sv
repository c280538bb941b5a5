// Latch-based clock gate; synthesis with ATL_SYNTH_MACROS uses the library's
// integrated cell
module atl_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic clk_gated
);

`ifdef ATL_SYNTH_MACROS
  ICGx2_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(clk_gated)
  );
`else
  logic en_latched;

  always_latch begin
    if (!clk) begin
      en_latched = en | test_en;
    end
  end

  assign clk_gated = clk & en_latched;
`endif

endmodule

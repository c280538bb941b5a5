// Flag of a bound checker that its unit's reset has been low once
module atl_reset_seen (
    input  logic clk,
    input  logic rst_n,
    output logic reset_seen
);

  // The unit's reset copy has no value before the first reset reaches it, so
  // the checker's assertions wait for that reset. The flag starts from an
  // initial value and is set in a plain always block, because Verilator stops
  // on a variable that both an initial block and always_ff assign.
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

endmodule

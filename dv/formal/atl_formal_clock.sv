// Clock of the gate proofs: one edge on every solver step
module atl_formal_clock (
    input logic clk
);

  logic clk_q = 1'b0;

  (* gclk *)logic step;

  always_ff @(posedge step) begin
    clk_q <= clk;
  end

  always @* begin
    assume (clk != clk_q);
  end

endmodule

// Registered reset of the block. The port rst_n loads one top flop, whose
// value is copied into one flop per unit, so every unit leaves reset in the
// same cycle and each reset tree gets a whole cycle. port_en is low from the
// edge where rst_n is first sampled low until the copies have ended; the
// handshake and request output flops load it, so every port is idle while
// the logic behind it is in reset or about to be.
module atl_reset #(
    parameter int unsigned COPIES = atl_pkg::RST_COPIES
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [COPIES-1:0] rst_copy_n,
    output logic              port_en
);

  // The copies are equal by construction. They are kept apart so that each
  // unit's reset tree starts from a flop of its own.
  (* keep *) logic              rst_top_q;
  (* keep *) logic [COPIES-1:0] rst_copy_q;

  always_ff @(posedge clk) begin
    rst_top_q  <= rst_n;
    rst_copy_q <= {COPIES{rst_top_q}};
  end

  assign rst_copy_n = rst_copy_q;
  assign port_en    = rst_n & rst_top_q & rst_copy_q[0];

endmodule

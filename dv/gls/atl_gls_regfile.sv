// Netlist simulation model of a 1R1W register-file macro with a bit mask
module atl_gls_regfile #(
    parameter  int unsigned WORDS  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[WORDS];

  // Read port
  //
  // The output goes to X after every cycle without a read. The macro leaves
  // it undefined then, and a wrapper that used it would pass in RTL only.
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= (raddr_in < WORDS) ? mem[raddr_in] : 'x;
    end else begin
      rdata_out <= 'x;
    end
  end

  // Write port with bit mask
  //
  // An unknown enable or address spoils every word it could reach.
  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      if (waddr_in < WORDS) begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end else if (wen_in !== 1'b0) begin
      for (int word = 0; word < WORDS; word++) begin
        if ($isunknown(waddr_in) || waddr_in == ADDR_W'(word)) begin
          mem[word] <= 'x;
        end
      end
    end
  end

endmodule

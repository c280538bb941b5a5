// Netlist simulation model of a single-port RAM macro without a write mask
module atl_gls_ram #(
    parameter  int unsigned WORDS  = 512,
    parameter  int unsigned WIDTH  = 8,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[WORDS];

  // Read data is only defined after a read cycle. Writes and idle cycles
  // leave X on the output, as the macro gives no promise there.
  always_ff @(posedge clk) begin
    rd_out <= 'x;
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in) && addr_in < WORDS) begin
      rd_out <= mem[addr_in];
    end
  end

  // Write
  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      if (addr_in < WORDS) begin
        mem[addr_in] <= wd_in;
      end
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (int word = 0; word < WORDS; word++) begin
        if ($isunknown(addr_in) || addr_in == ADDR_W'(word)) begin
          mem[word] <= 'x;
        end
      end
    end
  end

endmodule

// One read port, one write port with a bit mask, registered read data.
// A read of the word written in the same cycle returns the old contents, so
// callers forward same-cycle writes themselves. The read data holds while
// rd_en is low. Synthesis maps arrays above FLOP_LIMIT bits to the platform's
// register-file macros; simulation always uses this model.
module atl_ram_1r1w #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [WIDTH-1:0]  rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [WIDTH-1:0]  wr_data,
    input  logic [WIDTH-1:0]  wr_mask
);

  logic [WIDTH-1:0] mem[WORDS];

  // Write with bit mask
  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  // Registered read
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule

// Single-port RAM, registered read data that holds while en is low.
// A write returns no read data in its cycle.
module atl_ram_1p #(
    parameter int unsigned WORDS = 1024,
    parameter int unsigned WIDTH = 11,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [WIDTH-1:0]  wdata,
    output logic [WIDTH-1:0]  rdata
);

  logic [WIDTH-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule

// Burst check of one AXI request
module atl_ingress_check (
    input  logic [11:0] addr,
    input  logic [ 7:0] len,
    input  logic [ 2:0] size,
    input  logic [ 1:0] burst,
    output logic        supported
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_64B = 3'd6;
  localparam int unsigned LINE_W = 6;
  localparam int unsigned PAGE_W = 12;

  logic [PAGE_W-LINE_W:0] last_line;

  // A burst stays in its 4 KB page when its last line does not carry out
  assign last_line = {1'b0, addr[PAGE_W-1:LINE_W]} + (PAGE_W - LINE_W + 1)'(len[atl_pkg::LEN_W-1:0]);

  assign supported = (burst == BURST_INCR) &&
      (size == SIZE_64B) &&
      (len < 8'(atl_pkg::MAX_BEATS)) &&
      (addr[LINE_W-1:0] == '0) &&
      !last_line[PAGE_W-LINE_W];

endmodule

// Flop FIFO with valid/ready on both sides; for small depths
module atl_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    parameter bit GATE_STORAGE = 1'b0,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [CNT_W-1:0] count
);

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic             push;
  logic             pop;

  assign in_ready  = (count != CNT_W'(DEPTH));
  assign out_valid = (count != '0);
  assign push      = in_valid & in_ready;
  assign pop       = out_valid & out_ready;

  // Storage, optionally one gated group opened by push
  if (GATE_STORAGE) begin : g_gated
    logic [DEPTH-1:0][WIDTH-1:0] bank_q;

    atl_gated_bank #(
        .WIDTH     (WIDTH),
        .DEPTH     (DEPTH),
        .GROUP_SIZE(DEPTH)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (push),
        .waddr(wr_ptr),
        .wdata(in_data),
        .q    (bank_q)
    );

    assign out_data = bank_q[rd_ptr];
  end else begin : g_plain
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (push) begin
        mem[wr_ptr] <= in_data;
      end
    end

    assign out_data = mem[rd_ptr];
  end

  // Pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      if (push != pop) begin
        count <= push ? count + 1'b1 : count - 1'b1;
      end
    end
  end

endmodule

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
  //
  // Where DEPTH is no power of two, the read goes through a table padded with
  // zero words to the full pointer range, so every pointer value reads a
  // defined word.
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

    if (DEPTH == 2 ** PTR_W) begin : g_read
      assign out_data = bank_q[rd_ptr];
    end else begin : g_read_padded
      logic [WIDTH-1:0] read_words[2**PTR_W];

      for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
        assign read_words[entry] = bank_q[entry];
      end

      for (genvar entry = DEPTH; entry < 2 ** PTR_W; entry++) begin : g_pad
        assign read_words[entry] = '0;
      end

      assign out_data = read_words[rd_ptr];
    end
  end else begin : g_plain
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (push) begin
        mem[wr_ptr] <= in_data;
      end
    end

    if (DEPTH == 2 ** PTR_W) begin : g_read
      assign out_data = mem[rd_ptr];
    end else begin : g_read_padded
      logic [WIDTH-1:0] read_words[2**PTR_W];

      for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
        assign read_words[entry] = mem[entry];
      end

      for (genvar entry = DEPTH; entry < 2 ** PTR_W; entry++) begin : g_pad
        assign read_words[entry] = '0;
      end

      assign out_data = read_words[rd_ptr];
    end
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

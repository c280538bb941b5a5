// Formal harness of the gated bank, with the clock gate's latch model
module atl_gated_bank_formal #(
    parameter  int unsigned WIDTH  = 3,
    parameter  int unsigned DEPTH  = 8,
    parameter  int unsigned GROUP  = 2,
    parameter  int unsigned ODD    = 7,
    parameter  int unsigned ODD_GROUP = 3,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rst_free,
    input logic              we_free,
    input logic [ADDR_W-1:0] waddr_free,
    input logic [ WIDTH-1:0] wdata_free
);

  localparam logic [WIDTH-1:0] RESET_VALUE = WIDTH'(5);
  localparam int unsigned NUM_GROUPS = DEPTH / GROUP;
  localparam int unsigned ODD_GROUPS = (ODD + ODD_GROUP - 1) / ODD_GROUP;

  // The clock alternates on the solver's steps, and the inputs change only at
  // its rising edge, as they would coming from flops
  logic              clk_q = 1'b0;
  logic              rst_n;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  (* gclk *)logic              step;

  always_ff @(posedge step) begin
    clk_q <= clk;
  end

  always @* begin
    assume (clk != clk_q);
  end

  always_ff @(posedge clk) begin
    rst_n <= !rst_free;
    we    <= we_free;
    waddr <= waddr_free;
    wdata <= wdata_free;
  end

  // Banks under proof: with reset, without, and with a short last group
  logic [DEPTH-1:0][WIDTH-1:0] reset_q;
  logic [DEPTH-1:0][WIDTH-1:0] store_q;
  logic [  ODD-1:0][WIDTH-1:0] odd_q;

  atl_gated_bank #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .GROUP_SIZE (GROUP),
      .RESET      (1'b1),
      .RESET_VALUE(RESET_VALUE)
  ) u_reset_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .q    (reset_q)
  );

  atl_gated_bank #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .GROUP_SIZE(GROUP)
  ) u_store_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .q    (store_q)
  );

  atl_gated_bank #(
      .WIDTH     (WIDTH),
      .DEPTH     (ODD),
      .GROUP_SIZE(ODD_GROUP)
  ) u_odd_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .q    (odd_q)
  );

  // Group enables, expected from a divide rather than the bank's range compare
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    always @* begin
      a_reset_group_en :
      assert (u_reset_bank.g_group[g].u_gate.en == ((we && int'(waddr) / GROUP == g) || !rst_n));
      a_store_group_en :
      assert (u_store_bank.g_group[g].u_gate.en == (we && int'(waddr) / GROUP == g));
    end
  end

  for (genvar g = 0; g < ODD_GROUPS; g++) begin : g_odd_group
    always @* begin
      a_odd_group_en :
      assert (u_odd_bank.g_group[g].u_gate.en ==
              (we && int'(waddr) < ODD && int'(waddr) / ODD_GROUP == g));
    end
  end

  // Contents against the cycle before the last rising edge
  logic                         past_valid = 1'b0;
  logic                         past_reset;
  logic                         past_we;
  logic [ADDR_W-1:0]            past_waddr;
  logic [ WIDTH-1:0]            past_wdata;
  logic [ DEPTH-1:0][WIDTH-1:0] past_reset_q;
  logic [ DEPTH-1:0][WIDTH-1:0] past_store_q;
  logic [   ODD-1:0][WIDTH-1:0] past_odd_q;

  always_ff @(posedge clk) begin
    past_valid   <= 1'b1;
    past_reset   <= !rst_n;
    past_we      <= we;
    past_waddr   <= waddr;
    past_wdata   <= wdata;
    past_reset_q <= reset_q;
    past_store_q <= store_q;
    past_odd_q   <= odd_q;
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic written;

    assign written = past_we && (int'(past_waddr) == i);

    always @* begin
      if (past_valid) begin
        if (past_reset) begin
          a_reset : assert (reset_q[i] == RESET_VALUE);
        end else if (written) begin
          a_reset_write : assert (reset_q[i] == past_wdata);
        end else begin
          a_reset_hold : assert (reset_q[i] == past_reset_q[i]);
        end
        if (written) begin
          a_store_write : assert (store_q[i] == past_wdata);
        end else begin
          a_store_hold : assert (store_q[i] == past_store_q[i]);
        end
        if (i < ODD) begin
          if (written) begin
            a_odd_write : assert (odd_q[i] == past_wdata);
          end else begin
            a_odd_hold : assert (odd_q[i] == past_odd_q[i]);
          end
        end
      end
    end
  end

endmodule

// Assertions bound to atl_gated_bank, the same ones its formal harness proves
module atl_gated_bank_chk #(
    parameter  int unsigned             WIDTH       = 1,
    parameter  int unsigned             DEPTH       = 2,
    parameter  int unsigned             GROUP_SIZE  = 1,
    parameter  bit                      RESET       = 1'b0,
    parameter  logic        [WIDTH-1:0] RESET_VALUE = '0,
    localparam int unsigned             ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned             NUM_GROUPS  = (DEPTH + GROUP_SIZE - 1) / GROUP_SIZE
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             we,
    input logic [    ADDR_W-1:0]            waddr,
    input logic [     WIDTH-1:0]            wdata,
    input logic [     DEPTH-1:0][WIDTH-1:0] q,
    input logic [NUM_GROUPS-1:0]            group_en
);

  // The unit's reset copy has no value before the first reset reaches it, so
  // the assertions start one cycle after that reset. The disable condition is
  // not sampled, so a flag set by the first reset edge itself would already
  // enable the enable check, which has no antecedent, on unknown values. The
  // flag is compared with 1, so an unknown flag holds them off as well.
  logic reset_seen;
  logic checking;

  initial begin
    reset_seen = 1'b0;
    checking   = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
    checking <= reset_seen;
  end

  // Expected enables and written entries, from a divide rather than the
  // bank's range compare
  logic                             reset_load;
  logic                             write_valid;
  logic [NUM_GROUPS-1:0]            expected_en;
  logic [     DEPTH-1:0][WIDTH-1:0] held_bits;

  assign reset_load  = RESET && !rst_n;
  assign write_valid = we && (int'(waddr) < DEPTH);

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      expected_en[g] = (write_valid && (int'(waddr) / GROUP_SIZE == g)) || reset_load;
    end
    for (int i = 0; i < DEPTH; i++) begin
      held_bits[i] = (write_valid && (int'(waddr) == i)) ? '0 : '1;
    end
  end

  // A group's gate is open exactly when one of its entries is written, or in reset
  a_group_en :
  assert property (@(posedge clk) disable iff (checking !== 1'b1) group_en == expected_en);

  // A written entry takes the data, and every other entry holds
  logic [ADDR_W-1:0]            last_waddr;
  logic [ WIDTH-1:0]            last_wdata;
  logic [ DEPTH-1:0][WIDTH-1:0] last_q;
  logic [ DEPTH-1:0][WIDTH-1:0] last_held;

  always_ff @(posedge clk) begin
    last_waddr <= waddr;
    last_wdata <= wdata;
    last_q     <= q;
    last_held  <= held_bits;
  end

  a_write :
  assert property (@(posedge clk) disable iff (checking !== 1'b1)
      write_valid && !reset_load |=> q[last_waddr] === last_wdata);

  a_hold :
  assert property (@(posedge clk) disable iff (checking !== 1'b1)
      !reset_load |=> (q & last_held) === (last_q & last_held));

  // Reset loads every entry
  if (RESET) begin : g_reset
    a_reset :
    assert property (@(posedge clk) disable iff (checking !== 1'b1)
        reset_load |=> q == {DEPTH{RESET_VALUE}});
  end

endmodule

bind atl_gated_bank atl_gated_bank_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .GROUP_SIZE (GROUP_SIZE),
    .RESET      (RESET),
    .RESET_VALUE(RESET_VALUE)
) u_gated_bank_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .we      (we),
    .waddr   (waddr),
    .wdata   (wdata),
    .q       (q),
    .group_en(group_en)
);

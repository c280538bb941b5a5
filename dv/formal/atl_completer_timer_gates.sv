// Gate proof of the completer timer's issue-epoch bank, with the latch model of
// the clock gate
module atl_completer_timer_gates #(
    parameter  int unsigned NUM_SLOTS  = 4,
    parameter  int unsigned GROUP_SIZE = 2,
    localparam int unsigned SLOT_W     = $clog2(NUM_SLOTS)
) (
    input logic                 clk,
    input logic                 rst_free,
    input logic                 tick_free,
    input logic [         15:0] epoch_ticks_free,
    input logic                 alloc_valid_free,
    input logic [   SLOT_W-1:0] alloc_slot_free,
    input logic [NUM_SLOTS-1:0] waiting_free,
    input logic                 due_cancel_free,
    input logic                 timeout_ready_free
);

  // Clock on alternate solver steps, inputs from flops
  atl_formal_clock u_clock (.clk(clk));

  logic                 rst_n;
  logic                 tick;
  logic [         15:0] epoch_ticks;
  logic                 alloc_valid;
  logic [   SLOT_W-1:0] alloc_slot;
  logic [NUM_SLOTS-1:0] waiting;
  logic                 due_cancel;
  logic                 timeout_ready;

  always_ff @(posedge clk) begin
    rst_n         <= !rst_free;
    tick          <= tick_free;
    epoch_ticks   <= epoch_ticks_free;
    alloc_valid   <= alloc_valid_free;
    alloc_slot    <= alloc_slot_free;
    waiting       <= waiting_free;
    due_cancel    <= due_cancel_free;
    timeout_ready <= timeout_ready_free;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  atl_completer_timer #(
      .NUM_SLOTS (NUM_SLOTS),
      .GROUP_SIZE(GROUP_SIZE)
  ) u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .tick         (tick),
      .epoch_ticks  (epoch_ticks),
      .alloc_valid  (alloc_valid),
      .alloc_slot   (alloc_slot),
      .waiting      (waiting),
      .due_slot     (),
      .due_cancel   (due_cancel),
      .timeout_valid(),
      .timeout_ready(timeout_ready),
      .timeout_slot (),
      .fired        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Writes per slot, and the gated clock of each group
  localparam int unsigned NUM_GROUPS = NUM_SLOTS / GROUP_SIZE;

  logic [ NUM_SLOTS-1:0] stamp_write;
  logic [NUM_GROUPS-1:0] stamp_clk;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    assign stamp_write[s] = alloc_valid && alloc_slot == SLOT_W'(s);
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    assign stamp_clk[g] = u_timer.u_stamp_bank.g_group[g].u_gate.clk_gated;
  end

  atl_gate_check #(
      .NUM_ENTRIES(NUM_SLOTS),
      .GROUP_SIZE (GROUP_SIZE)
  ) u_stamp_check (
      .clk      (clk),
      .write    (stamp_write),
      .group_clk(stamp_clk)
  );

endmodule

// Local timeout of the completer for the proofs: any waiting slot may time out in
// any cycle. The real timer fires a slot only 33 epochs after its request, far past
// the proof depth, and every slot it fires is also one that this model can fire.
// The harness drives the choice of slot and cycle through the epoch length input.
module atl_completer_timer #(
    parameter  int unsigned NUM_SLOTS = atl_pkg::NUM_CPL_SLOTS,
    localparam int unsigned SLOT_W    = $clog2(NUM_SLOTS)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 tick,
    input  logic [         15:0] epoch_ticks,

    input  logic                 alloc_valid,
    input  logic [   SLOT_W-1:0] alloc_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NUM_SLOTS-1:0] waiting,
    output logic [   SLOT_W-1:0] due_slot,
    input  logic                 due_cancel,
    output logic                 timeout_valid,
    input  logic                 timeout_ready,
    output logic [   SLOT_W-1:0] timeout_slot,
    output logic                 fired
);

  logic              fire_choice;
  logic [SLOT_W-1:0] slot_choice;
  logic              queue_ready;

  assign fire_choice = tick && epoch_ticks[0];
  assign slot_choice = epoch_ticks[SLOT_W:1];

  assign due_slot = slot_choice;
  assign fired = fire_choice && waiting[slot_choice] && !due_cancel && queue_ready;

  atl_fifo #(
      .DEPTH(4),
      .WIDTH(SLOT_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fired),
      .in_ready (queue_ready),
      .in_data  (slot_choice),
      .out_valid(timeout_valid),
      .out_ready(timeout_ready),
      .out_data (timeout_slot),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule

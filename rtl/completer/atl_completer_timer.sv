// Local timeout of the completer slots: an epoch counter and a sweep.
// Every slot keeps the epoch of its request, and the sweep visits one slot per
// cycle while some slot waits for local memory. A slot 33 or more epochs old
// is due, so it times out between 32 and 34 epochs after it was taken.
module atl_completer_timer #(
    parameter  int unsigned NUM_SLOTS = atl_pkg::NUM_CPL_SLOTS,
    parameter  int unsigned GROUP_SIZE = (NUM_SLOTS < 32) ? NUM_SLOTS : 32,
    localparam int unsigned SLOT_W    = $clog2(NUM_SLOTS)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 tick,
    input  logic [         15:0] epoch_ticks,
    input  logic                 alloc_valid,
    input  logic [   SLOT_W-1:0] alloc_slot,
    input  logic [NUM_SLOTS-1:0] waiting,
    output logic [   SLOT_W-1:0] due_slot,
    input  logic                 due_cancel,
    output logic                 timeout_valid,
    input  logic                 timeout_ready,
    output logic [   SLOT_W-1:0] timeout_slot,
    output logic                 fired
);

  localparam int unsigned EPOCH_W = atl_pkg::EPOCH_W;
  localparam logic [EPOCH_W-1:0] DUE_AGE = EPOCH_W'(33);

  logic [         15:0]              tick_count;
  logic [  EPOCH_W-1:0]              epoch;
  logic [NUM_SLOTS-1:0][EPOCH_W-1:0] stamp;
  logic [   SLOT_W-1:0]              sweep_index;
  logic                              sweep_run;
  logic                              queue_ready;
  logic [  EPOCH_W-1:0]              age;
  logic                              due_valid;

  // Epoch counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
      epoch      <= '0;
    end else if (tick) begin
      if (tick_count + 16'd1 >= epoch_ticks) begin
        tick_count <= '0;
        epoch      <= epoch + 1'b1;
      end else begin
        tick_count <= tick_count + 16'd1;
      end
    end
  end

  // Issue epochs, in gated groups of slots
  atl_gated_bank #(
      .WIDTH     (EPOCH_W),
      .DEPTH     (NUM_SLOTS),
      .GROUP_SIZE(GROUP_SIZE)
  ) u_stamp_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (alloc_valid),
      .waddr(alloc_slot),
      .wdata(epoch),
      .q    (stamp)
  );

  // Sweep
  assign sweep_run = (|waiting) & queue_ready;
  assign age       = epoch - stamp[sweep_index];
  assign due_valid = sweep_run && waiting[sweep_index] && (age >= DUE_AGE);
  assign due_slot  = sweep_index;
  assign fired     = due_valid & ~due_cancel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_index <= '0;
    end else if (sweep_run) begin
      sweep_index <= sweep_index + 1'b1;
    end
  end

  atl_fifo #(
      .DEPTH(4),
      .WIDTH(SLOT_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fired),
      .in_ready (queue_ready),
      .in_data  (sweep_index),
      .out_valid(timeout_valid),
      .out_ready(timeout_ready),
      .out_data (timeout_slot),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule

// Free-running timebase divider and per-class epoch counters
module atl_timeout_timebase #(
    parameter int unsigned NUM_CLASSES = atl_pkg::NUM_CLASSES,
    parameter int unsigned EPOCH_W = atl_pkg::EPOCH_W,
    parameter int unsigned COUNT_W = 16
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [    COUNT_W-1:0]              timebase_div,
    input  logic [NUM_CLASSES-1:0][COUNT_W-1:0] epoch_ticks,
    output logic                                tick,
    output logic [NUM_CLASSES-1:0][EPOCH_W-1:0] epoch
);

  logic [    COUNT_W-1:0]              cycle_count;
  logic [    COUNT_W-1:0]              cycle_last;
  logic                                tick_next;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] tick_count;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] tick_last;
  logic [NUM_CLASSES-1:0]              epoch_step;

  // Divider, a setting of 0 counts as 1
  assign cycle_last = (timebase_div == '0) ? '0 : timebase_div - 1'b1;
  assign tick_next  = (cycle_count >= cycle_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= '0;
      tick        <= 1'b0;
    end else begin
      cycle_count <= tick_next ? '0 : cycle_count + 1'b1;
      tick        <= tick_next;
    end
  end

  // Epoch counters
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    assign tick_last[c]  = (epoch_ticks[c] == '0) ? '0 : epoch_ticks[c] - 1'b1;
    assign epoch_step[c] = tick & (tick_count[c] >= tick_last[c]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tick_count[c] <= '0;
        epoch[c]      <= '0;
      end else if (tick) begin
        tick_count[c] <= epoch_step[c] ? '0 : tick_count[c] + 1'b1;
        epoch[c]      <= epoch_step[c] ? epoch[c] + 1'b1 : epoch[c];
      end
    end
  end

endmodule

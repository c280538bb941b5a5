// Idle detection and the four-phase low-power handshake with the link layer.
// After cfg.idle_cycles quiet cycles lp_req rises, and any activity (once
// lp_ack has risen) or the link layer leaving on its own brings it down again. lp_block covers the
// whole episode, from lp_req rising until lp_ack is low after lp_req fell.
module atl_link_pwr (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [15:0] idle_cycles,
    input  logic        quiet,
    input  logic        wake,
    input  logic        lp_ack,
    output logic        lp_req,
    output logic        lp_block
);

  typedef enum logic [1:0] {
    PWR_RUN  = 2'd0,
    PWR_REQ  = 2'd1,
    PWR_EXIT = 2'd2
  } pwr_state_e;

  pwr_state_e        state;
  logic       [15:0] quiet_count;
  logic              acked;
  logic              woken;
  logic              enter;
  logic              leave;

  // An idle_cycles of zero keeps the port out of low power
  assign enter = (state == PWR_RUN) && quiet && (idle_cycles != '0) &&
      (quiet_count >= idle_cycles - 16'd1);
  // lp_req may fall only once lp_ack has risen, so a wake that comes before
  // the acknowledge is remembered and acted on when it arrives
  assign leave = (state == PWR_REQ) &&
      (((wake || woken) && (acked || lp_ack)) || (acked && !lp_ack));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= PWR_RUN;
      quiet_count <= '0;
      acked       <= 1'b0;
      woken       <= 1'b0;
    end else begin
      unique case (state)
        PWR_RUN: begin
          if (enter) begin
            state <= PWR_REQ;
          end
        end
        PWR_REQ: begin
          if (leave) begin
            state <= PWR_EXIT;
          end
        end
        default: begin
          if (!lp_ack) begin
            state <= PWR_RUN;
          end
        end
      endcase

      if ((state != PWR_RUN) || !quiet || enter) begin
        if (quiet_count != '0) begin
          quiet_count <= '0;
        end
      end else if (quiet_count != '1) begin
        quiet_count <= quiet_count + 16'd1;
      end

      if (state == PWR_REQ) begin
        if (lp_ack && !acked) begin
          acked <= 1'b1;
        end
      end else if (acked) begin
        acked <= 1'b0;
      end

      if ((state == PWR_REQ) && !leave) begin
        if (wake && !woken) begin
          woken <= 1'b1;
        end
      end else if (woken) begin
        woken <= 1'b0;
      end
    end
  end

  assign lp_req   = (state == PWR_REQ);
  assign lp_block = (state != PWR_RUN);

endmodule

// Idle detection and the four-phase low-power handshake with the link layer.
// After cfg.idle_cycles quiet cycles lp_req rises, and any activity (once
// lp_ack has risen) or the link layer leaving on its own brings it down again.
// lp_block covers the whole episode, from lp_req rising until lp_ack is low
// after lp_req fell.
module atl_link_pwr (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        port_en,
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
  pwr_state_e        state_next;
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

  always_comb begin
    state_next = state;
    unique case (state)
      PWR_RUN: begin
        if (enter) begin
          state_next = PWR_REQ;
        end
      end
      PWR_REQ: begin
        if (leave) begin
          state_next = PWR_EXIT;
        end
      end
      default: begin
        if (!lp_ack) begin
          state_next = PWR_RUN;
        end
      end
    endcase
  end

  // Reset enters PWR_EXIT rather than PWR_RUN. The link layer may still be in
  // low power from before the reset, and nothing may be sent until it has
  // dropped lp_ack.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= PWR_EXIT;
      quiet_count <= '0;
      acked       <= 1'b0;
      woken       <= 1'b0;
    end else begin
      if (state_next != state) begin
        state <= state_next;
      end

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

  // Request flop, cleared by port_en at the first edge of a reset
  always_ff @(posedge clk) begin
    if (!port_en) begin
      lp_req <= 1'b0;
    end else if (lp_req != (state_next == PWR_REQ)) begin
      lp_req <= (state_next == PWR_REQ);
    end
  end

  assign lp_block = (state != PWR_RUN);

endmodule

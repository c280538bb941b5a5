// Assertions for atl_regs
module atl_regs_chk #(
    parameter int unsigned NUM_COUNTERS = 20,
    parameter int unsigned LOG_COUNT_W = 4,
    parameter int unsigned NUM_INTS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic port_en,

    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        write_fire,

    input logic        tbl_req_valid,
    input logic        tbl_req_write,
    input logic        tbl_req_sel,
    input logic [ 9:0] tbl_req_index,
    input logic [15:0] tbl_req_wdata,
    input logic        tbl_ack,

    input logic hcmd_cmd_valid,
    input logic hcmd_cmd_done,
    input logic cmd_busy,

    input logic                          cnt_clear,
    input logic [NUM_COUNTERS-1:0][31:0] cnt_q,
    input logic [ LOG_COUNT_W-1:0]       log_count,
    input logic                          log_pop,
    input logic [    NUM_INTS-1:0]       int_status_q,
    input logic [    NUM_INTS-1:0]       int_enable_q,
    input logic                          irq
);

  // APB protocol. PREADY, PSLVERR and irq are idle from the cycle after the
  // port rst_n falls until the unit has left reset.
  a_idle_after_port_reset :
  assert property (@(posedge clk) !port_en |=> !apb_pready && !apb_pslverr && !irq);

  a_error_only_on_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) apb_pslverr |-> apb_pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      apb_pslverr |-> apb_psel && apb_penable);

  a_unmapped_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      apb_psel && apb_penable && apb_pready && apb_pslverr && !apb_pwrite |-> apb_prdata == '0);

  // Registered response. Checks over two cycles also take the sampled rst_n or
  // port_en, because both rise at the last reset edge itself and the disable
  // condition is not sampled.
  a_wait_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      apb_pready |-> $past(apb_psel && apb_penable && !apb_pready));

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      rst_n && apb_pready |=> !apb_pready);

  // A write decoded while port_en is low is undone by the reset that follows
  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      write_fire && port_en |=> apb_pready && !write_fire);

  // The master must hold the transfer while PREADY is low
  a_master_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      apb_psel && apb_penable && !apb_pready && port_en
      |=> apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ));

  // Table request
  a_tbl_held_until_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      rst_n && tbl_req_valid && !tbl_ack
      |=> tbl_req_valid && $stable(
      tbl_req_write
  ) && $stable(
      tbl_req_sel
  ) && $stable(
      tbl_req_index
  ) && $stable(
      tbl_req_wdata
  ));

  a_tbl_drops_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      rst_n && tbl_req_valid && tbl_ack |=> !tbl_req_valid);

  // Health command
  a_cmd_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      rst_n && hcmd_cmd_valid |=> !hcmd_cmd_valid);

  a_cmd_busy_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) hcmd_cmd_valid |-> cmd_busy);

  a_cmd_done_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) hcmd_cmd_done |-> cmd_busy);

  // Counters move only upward between clears. The sampled rst_n is in the
  // antecedent, because the last reset edge comes after port_en has risen.
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    a_counter_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n || !port_en)
        rst_n && !cnt_clear |=> cnt_q[i] >= $past(cnt_q[i]));
  end

  // Error log
  a_log_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) log_count <= LOG_COUNT_W'(8));

  a_log_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) log_pop |-> log_count != '0);

  // Interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      port_en |=> irq == |(int_status_q & int_enable_q));

endmodule

bind atl_regs atl_regs_chk #(
    .NUM_COUNTERS(NUM_COUNTERS),
    .LOG_COUNT_W (LOG_COUNT_W),
    .NUM_INTS    (NUM_INTS)
) u_atl_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_en       (port_en),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_prdata    (apb_prdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .write_fire    (write_fire),
    .tbl_req_valid (tbl.req_valid),
    .tbl_req_write (tbl.req_write),
    .tbl_req_sel   (tbl.req_sel),
    .tbl_req_index (tbl.req_index),
    .tbl_req_wdata (tbl.req_wdata),
    .tbl_ack       (tbl.ack),
    .hcmd_cmd_valid(hcmd.cmd_valid),
    .hcmd_cmd_done (hcmd.cmd_done),
    .cmd_busy      (cmd_busy),
    .cnt_clear     (cnt_clear),
    .cnt_q         (cnt_q),
    .log_count     (log_count),
    .log_pop       (log_pop),
    .int_status_q  (int_status_q),
    .int_enable_q  (int_enable_q),
    .irq           (irq)
);

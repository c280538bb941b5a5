// Unit testbench wrapper: atl_link with its interfaces brought out flat
module tb_atl_link #(
    parameter bit HAS_COMPLETER = 1'b1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [15:0] idle_cycles,
    output logic        has_completer,

    output logic         tl_tx_d_valid,
    output logic         tl_tx_d_sop,
    output logic         tl_tx_d_eop,
    output logic         tl_tx_d_vc,
    output logic [127:0] tl_tx_d_hdr,
    output logic [511:0] tl_tx_d_data,
    output logic [ 63:0] tl_tx_d_be,
    output logic         tl_tx_h_valid,
    output logic [127:0] tl_tx_h_hdr,
    input  logic [  1:0] lk_tx_credit_vc0,
    input  logic [  1:0] lk_tx_credit_vc1,
    input  logic         lk_rx_d_valid,
    input  logic         lk_rx_d_sop,
    input  logic         lk_rx_d_eop,
    input  logic         lk_rx_d_vc,
    input  logic [127:0] lk_rx_d_hdr,
    input  logic [511:0] lk_rx_d_data,
    input  logic [ 63:0] lk_rx_d_be,
    input  logic         lk_rx_h_valid,
    input  logic [127:0] lk_rx_h_hdr,
    output logic [  1:0] tl_rx_credit_vc0,
    output logic [  1:0] tl_rx_credit_vc1,
    output logic         tl_ready,
    output logic         lp_req,
    input  logic         lp_ack,

    input  logic         req_hdr_valid,
    output logic         req_hdr_ready,
    input  logic [127:0] req_hdr_hdr,
    input  logic         req_data_valid,
    output logic         req_data_ready,
    input  logic         req_data_sop,
    input  logic         req_data_eop,
    input  logic [  1:0] req_data_beats_m1,
    input  logic [127:0] req_data_hdr,
    input  logic [511:0] req_data_data,
    input  logic [ 63:0] req_data_be,
    input  logic         cpl_data_valid,
    output logic         cpl_data_ready,
    input  logic         cpl_data_sop,
    input  logic         cpl_data_eop,
    input  logic [  1:0] cpl_data_beats_m1,
    input  logic [127:0] cpl_data_hdr,
    input  logic [511:0] cpl_data_data,
    input  logic [ 63:0] cpl_data_be,

    output logic         rsp_valid,
    input  logic         rsp_ready,
    output logic         rsp_sop,
    output logic         rsp_eop,
    output logic [  1:0] rsp_beats_m1,
    output logic [127:0] rsp_hdr,
    output logic [511:0] rsp_data,
    output logic [ 63:0] rsp_be,
    output logic         inb_valid,
    input  logic         inb_ready,
    output logic         inb_sop,
    output logic         inb_eop,
    output logic [  1:0] inb_beats_m1,
    output logic [127:0] inb_hdr,
    output logic [511:0] inb_data,
    output logic [ 63:0] inb_be,

    input  logic any_busy,
    input  logic axi_activity,
    input  logic ingress_busy,
    input  logic rob_busy,
    input  logic drain_busy,
    input  logic completer_busy,
    output logic lp_block,
    output logic inbound_dropped
);

  atl_pkg::atl_cfg_t cfg;
  atl_pkg::atl_evt_t evt;
  logic              unit_rst_n;
  logic              port_en;

  assign has_completer = HAS_COMPLETER;

  // Registered reset and port_en, made as the top makes them
  atl_reset #(
      .COPIES(1)
  ) u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_copy_n(unit_rst_n),
      .port_en   (port_en)
  );

  // Cycle watchdog. Every test starts with a reset and runs for a few
  // thousand cycles, so a test still waiting this long after one has hung.
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  int unsigned cycles_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else begin
      cycles_since_reset <= cycles_since_reset + 1;
      if (cycles_since_reset == WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles since the last reset", WATCHDOG_CYCLES);
      end
    end
  end

  atl_msg_if req_hdr ();
  atl_msg_if req_data ();
  atl_msg_if cpl_data ();
  atl_msg_if rsp ();
  atl_msg_if inb ();
  atl_tagstate_if tagstate ();
  atl_pwr_if pwr ();

  always_comb begin
    cfg = '0;
    cfg.idle_cycles = idle_cycles;
  end

  assign req_hdr.valid            = req_hdr_valid;
  assign req_hdr.sop              = 1'b1;
  assign req_hdr.eop              = 1'b1;
  assign req_hdr.vc               = 1'b0;
  assign req_hdr.beats_m1         = '0;
  assign req_hdr.hdr              = req_hdr_hdr;
  assign req_hdr.data             = '0;
  assign req_hdr.be               = '0;
  assign req_hdr_ready            = req_hdr.ready;

  assign req_data.valid           = req_data_valid;
  assign req_data.sop             = req_data_sop;
  assign req_data.eop             = req_data_eop;
  assign req_data.vc              = 1'b0;
  assign req_data.beats_m1        = req_data_beats_m1;
  assign req_data.hdr             = req_data_hdr;
  assign req_data.data            = req_data_data;
  assign req_data.be              = req_data_be;
  assign req_data_ready           = req_data.ready;

  assign cpl_data.valid           = cpl_data_valid;
  assign cpl_data.sop             = cpl_data_sop;
  assign cpl_data.eop             = cpl_data_eop;
  assign cpl_data.vc              = 1'b1;
  assign cpl_data.beats_m1        = cpl_data_beats_m1;
  assign cpl_data.hdr             = cpl_data_hdr;
  assign cpl_data.data            = cpl_data_data;
  assign cpl_data.be              = cpl_data_be;
  assign cpl_data_ready           = cpl_data.ready;

  assign rsp_valid                = rsp.valid;
  assign rsp.ready                = rsp_ready;
  assign rsp_sop                  = rsp.sop;
  assign rsp_eop                  = rsp.eop;
  assign rsp_beats_m1             = rsp.beats_m1;
  assign rsp_hdr                  = rsp.hdr;
  assign rsp_data                 = rsp.data;
  assign rsp_be                   = rsp.be;

  assign inb_valid                = inb.valid;
  assign inb.ready                = inb_ready;
  assign inb_sop                  = inb.sop;
  assign inb_eop                  = inb.eop;
  assign inb_beats_m1             = inb.beats_m1;
  assign inb_hdr                  = inb.hdr;
  assign inb_data                 = inb.data;
  assign inb_be                   = inb.be;

  assign tagstate.live            = '0;
  assign tagstate.quarantined     = '0;
  assign tagstate.any_live        = any_busy;
  assign tagstate.any_quarantined = 1'b0;
  assign tagstate.any_busy        = any_busy;

  assign pwr.axi_activity         = axi_activity;
  assign pwr.ingress_busy         = ingress_busy;
  assign pwr.rob_busy             = rob_busy;
  assign pwr.drain_busy           = drain_busy;
  assign pwr.completer_busy       = completer_busy;
  assign lp_block                 = pwr.lp_block;
  assign inbound_dropped          = evt.inbound_dropped;

  atl_link #(
      .HAS_COMPLETER(HAS_COMPLETER)
  ) u_dut (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .port_en         (port_en),
      .cfg             (cfg),
      .tl_tx_d_valid   (tl_tx_d_valid),
      .tl_tx_d_sop     (tl_tx_d_sop),
      .tl_tx_d_eop     (tl_tx_d_eop),
      .tl_tx_d_vc      (tl_tx_d_vc),
      .tl_tx_d_hdr     (tl_tx_d_hdr),
      .tl_tx_d_data    (tl_tx_d_data),
      .tl_tx_d_be      (tl_tx_d_be),
      .tl_tx_h_valid   (tl_tx_h_valid),
      .tl_tx_h_hdr     (tl_tx_h_hdr),
      .lk_tx_credit_vc0(lk_tx_credit_vc0),
      .lk_tx_credit_vc1(lk_tx_credit_vc1),
      .lk_rx_d_valid   (lk_rx_d_valid),
      .lk_rx_d_sop     (lk_rx_d_sop),
      .lk_rx_d_eop     (lk_rx_d_eop),
      .lk_rx_d_vc      (lk_rx_d_vc),
      .lk_rx_d_hdr     (lk_rx_d_hdr),
      .lk_rx_d_data    (lk_rx_d_data),
      .lk_rx_d_be      (lk_rx_d_be),
      .lk_rx_h_valid   (lk_rx_h_valid),
      .lk_rx_h_hdr     (lk_rx_h_hdr),
      .tl_rx_credit_vc0(tl_rx_credit_vc0),
      .tl_rx_credit_vc1(tl_rx_credit_vc1),
      .tl_ready        (tl_ready),
      .lp_req          (lp_req),
      .lp_ack          (lp_ack),
      .req_hdr         (req_hdr),
      .req_data        (req_data),
      .cpl_data        (cpl_data),
      .rsp             (rsp),
      .inb             (inb),
      .tagstate        (tagstate),
      .pwr             (pwr),
      .evt             (evt)
  );

endmodule

// Units shared by both builds: ingress, table, matcher, reorder buffer,
// timeout engine, health manager, link interface and registers. The bridge
// top adds the completer on the cpl_data, inb, timebase and pwr connections.
module atl_core #(
    parameter bit HAS_COMPLETER = 1'b0
) (
    input logic clk,
    input logic [atl_pkg::RST_COMPLETER-1:0] rst_copy_n,
    input logic port_en,
    input logic [atl_pkg::NODE_W-1:0] src_node,

    atl_axi_if s_axi,

    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,
    output logic        irq,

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

    // Completer side
    atl_msg_if  cpl_data,
    atl_msg_if  inb,
    atl_tick_if timebase,
    atl_pwr_if  pwr,
    output atl_pkg::atl_cfg_t cfg,
    input  atl_pkg::atl_evt_t evt_completer
);

  localparam int unsigned TAG_COUNT_W = $clog2(atl_pkg::NUM_TAGS + 1);

  // Unit connections
  atl_alloc_if alloc ();
  atl_tx_if tx ();
  atl_rsp_if rsp ();
  atl_abort_if abort_read ();
  atl_abort_if abort_write ();
  atl_tagstate_if tagstate ();
  atl_cpl_if cpl_match ();
  atl_cpl_if cpl_read ();
  atl_cpl_if cpl_write ();
  atl_cpl_if cpl_head ();
  atl_cpl_if cpl_local ();
  atl_rob_alloc_if rob_alloc ();
  atl_rob_data_if rob_data ();
  atl_ret_if ret ();
  atl_hlookup_if hl_alloc_next ();
  atl_hlookup_if hl_alloc ();
  atl_hlookup_if hl_tx_next ();
  atl_hlookup_if hl_tx ();
  atl_walk_if walk ();
  atl_strike_if strike ();
  atl_drain_if drain ();
  atl_msg_if tx_hdr ();
  atl_msg_if tx_data ();
  atl_msg_if rx_rsp ();
  atl_tbl_if tbl ();
  atl_hcmd_if hcmd ();
  atl_log_if log_ort ();
  atl_log_if log_health ();

  atl_pkg::atl_evt_t evt_ingress;
  atl_pkg::atl_evt_t evt_ort;
  atl_pkg::atl_evt_t evt_match;
  atl_pkg::atl_evt_t evt_timeout;
  atl_pkg::atl_evt_t evt_health;
  atl_pkg::atl_evt_t evt_link;

  logic [1:0] log_lost;
  logic drain_dropped;
  logic [TAG_COUNT_W-1:0] tags_free;
  logic [TAG_COUNT_W-1:0] tags_quarantined;

  atl_ingress u_ingress (
      .clk          (clk),
      .rst_n        (rst_copy_n[atl_pkg::RST_INGRESS]),
      .port_en      (port_en),
      .cfg          (cfg),
      .src_node     (src_node),
      .evt          (evt_ingress),
      .axi          (s_axi),
      .tbl          (tbl),
      .hl_alloc_next(hl_alloc_next),
      .hl_alloc     (hl_alloc),
      .hl_tx_next   (hl_tx_next),
      .hl_tx        (hl_tx),
      .alloc        (alloc),
      .rob          (rob_alloc),
      .cpl          (cpl_local),
      .pwr          (pwr),
      .drain        (drain),
      .tx           (tx),
      .tx_hdr       (tx_hdr),
      .tx_data      (tx_data)
  );

  atl_ort u_ort (
      .clk             (clk),
      .rst_n           (rst_copy_n[atl_pkg::RST_ORT]),
      .cfg             (cfg),
      .alloc           (alloc),
      .tx              (tx),
      .rsp             (rsp),
      .abort_read      (abort_read),
      .abort_write     (abort_write),
      .ret             (ret),
      .cpl_read        (cpl_read),
      .cpl_write       (cpl_write),
      .cpl_head        (cpl_head),
      .strike          (strike),
      .log             (log_ort),
      .tagstate        (tagstate),
      .evt             (evt_ort),
      .log_lost        (log_lost),
      .tags_free       (tags_free),
      .tags_quarantined(tags_quarantined)
  );

  atl_rsp_match u_rsp_match (
      .clk     (clk),
      .rst_n   (rst_copy_n[atl_pkg::RST_MATCH]),
      .rx      (rx_rsp),
      .rsp     (rsp),
      .rob_data(rob_data),
      .cpl     (cpl_match),
      .strike  (strike),
      .drain   (drain),
      .evt     (evt_match)
  );

  atl_rob u_rob (
      .clk         (clk),
      .rst_n       (rst_copy_n[atl_pkg::RST_ROB]),
      .port_en     (port_en),
      .alloc       (rob_alloc),
      .rdata       (rob_data),
      .cpl_match   (cpl_match),
      .cpl_lane0   (cpl_read),
      .cpl_lane1   (cpl_write),
      .cpl_tx_abort(cpl_head),
      .cpl_local   (cpl_local),
      .ret         (ret),
      .axi         (s_axi),
      .pwr         (pwr)
  );

  atl_timeout u_timeout (
      .clk     (clk),
      .rst_n   (rst_copy_n[atl_pkg::RST_TIMEOUT]),
      .cfg     (cfg),
      .alloc   (alloc),
      .tagstate(tagstate),
      .abort_rd(abort_read),
      .abort_wr(abort_write),
      .walk    (walk),
      .timebase(timebase),
      .evt     (evt_timeout)
  );

  atl_health u_health (
      .clk          (clk),
      .rst_n        (rst_copy_n[atl_pkg::RST_HEALTH]),
      .cfg          (cfg),
      .strike       (strike),
      .walk         (walk),
      .lookup0      (hl_alloc_next),
      .lookup1      (hl_alloc),
      .lookup2      (hl_tx_next),
      .lookup3      (hl_tx),
      .hcmd         (hcmd),
      .drain        (drain),
      .timebase     (timebase),
      .log          (log_health),
      .pwr          (pwr),
      .evt          (evt_health),
      .drain_dropped(drain_dropped)
  );

  atl_link #(
      .HAS_COMPLETER(HAS_COMPLETER)
  ) u_link (
      .clk             (clk),
      .rst_n           (rst_copy_n[atl_pkg::RST_LINK]),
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
      .req_hdr         (tx_hdr),
      .req_data        (tx_data),
      .cpl_data        (cpl_data),
      .rsp             (rx_rsp),
      .inb             (inb),
      .tagstate        (tagstate),
      .pwr             (pwr),
      .evt             (evt_link)
  );

  atl_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_copy_n[atl_pkg::RST_REGS]),
      .port_en         (port_en),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (apb_pprot),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .cfg             (cfg),
      .tbl             (tbl),
      .hcmd            (hcmd),
      .tagstate        (tagstate),
      .tags_free       (tags_free),
      .tags_quarantined(tags_quarantined),
      .log_ort         (log_ort),
      .log_health      (log_health),
      .log_lost_ort    (log_lost),
      .evt_ingress     (evt_ingress),
      .evt_ort         (evt_ort),
      .evt_match       (evt_match),
      .evt_timeout     (evt_timeout),
      .evt_health      (evt_health),
      .evt_link        (evt_link),
      .evt_completer   (evt_completer),
      .drain_dropped   (drain_dropped),
      .irq             (irq)
  );

endmodule

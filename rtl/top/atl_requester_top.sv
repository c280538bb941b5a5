// Requester build: AXI4 slave, link port and APB registers over the tracking core
module atl_requester_top (
    input logic clk,
    input logic rst_n,
    input logic [atl_pkg::NODE_W-1:0] src_node,

    // AXI4 slave
    input  logic [ 7:0] s_axi_awid,
    input  logic [63:0] s_axi_awaddr,
    input  logic [ 7:0] s_axi_awlen,
    input  logic [ 2:0] s_axi_awsize,
    input  logic [ 1:0] s_axi_awburst,
    input  logic        s_axi_awlock,
    input  logic [ 3:0] s_axi_awcache,
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,

    input  logic [511:0] s_axi_wdata,
    input  logic [ 63:0] s_axi_wstrb,
    input  logic         s_axi_wlast,
    input  logic         s_axi_wvalid,
    output logic         s_axi_wready,

    output logic [7:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    output logic [3:0] s_axi_buser,
    output logic       s_axi_bvalid,
    input  logic       s_axi_bready,

    input  logic [ 7:0] s_axi_arid,
    input  logic [63:0] s_axi_araddr,
    input  logic [ 7:0] s_axi_arlen,
    input  logic [ 2:0] s_axi_arsize,
    input  logic [ 1:0] s_axi_arburst,
    input  logic        s_axi_arlock,
    input  logic [ 3:0] s_axi_arcache,
    input  logic [ 2:0] s_axi_arprot,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,

    output logic [  7:0] s_axi_rid,
    output logic [511:0] s_axi_rdata,
    output logic [  1:0] s_axi_rresp,
    output logic [  3:0] s_axi_ruser,
    output logic         s_axi_rlast,
    output logic         s_axi_rvalid,
    input  logic         s_axi_rready,

    // APB4 slave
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

    output logic irq,

    // Link port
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

    output logic tl_ready,
    output logic lp_req,
    input  logic lp_ack
);

  logic [atl_pkg::RST_COMPLETER-1:0] rst_copy_n;
  logic port_en;

  atl_reset #(
      .COPIES(atl_pkg::RST_COMPLETER)
  ) u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_copy_n(rst_copy_n),
      .port_en   (port_en)
  );

  atl_axi_if s_axi ();

  // Slave request side
  assign s_axi.awid    = s_axi_awid;
  assign s_axi.awaddr  = s_axi_awaddr;
  assign s_axi.awlen   = s_axi_awlen;
  assign s_axi.awsize  = s_axi_awsize;
  assign s_axi.awburst = s_axi_awburst;
  assign s_axi.awlock  = s_axi_awlock;
  assign s_axi.awcache = s_axi_awcache;
  assign s_axi.awprot  = s_axi_awprot;
  assign s_axi.awvalid = s_axi_awvalid;
  assign s_axi_awready = s_axi.awready;

  assign s_axi.wdata  = s_axi_wdata;
  assign s_axi.wstrb  = s_axi_wstrb;
  assign s_axi.wlast  = s_axi_wlast;
  assign s_axi.wvalid = s_axi_wvalid;
  assign s_axi_wready = s_axi.wready;

  assign s_axi.arid    = s_axi_arid;
  assign s_axi.araddr  = s_axi_araddr;
  assign s_axi.arlen   = s_axi_arlen;
  assign s_axi.arsize  = s_axi_arsize;
  assign s_axi.arburst = s_axi_arburst;
  assign s_axi.arlock  = s_axi_arlock;
  assign s_axi.arcache = s_axi_arcache;
  assign s_axi.arprot  = s_axi_arprot;
  assign s_axi.arvalid = s_axi_arvalid;
  assign s_axi_arready = s_axi.arready;

  // Slave response side
  assign s_axi_bid    = s_axi.bid;
  assign s_axi_bresp  = s_axi.bresp;
  assign s_axi_buser  = s_axi.buser;
  assign s_axi_bvalid = s_axi.bvalid;
  assign s_axi.bready = s_axi_bready;

  assign s_axi_rid    = s_axi.rid;
  assign s_axi_rdata  = s_axi.rdata;
  assign s_axi_rresp  = s_axi.rresp;
  assign s_axi_ruser  = s_axi.ruser;
  assign s_axi_rlast  = s_axi.rlast;
  assign s_axi_rvalid = s_axi.rvalid;
  assign s_axi.rready = s_axi_rready;

  // No completer in this build
  atl_msg_if cpl_data ();
  atl_msg_if inb ();
  atl_tick_if timebase ();
  atl_pwr_if pwr ();

  // The configuration is used only by the completer in the bridge build
  /* verilator lint_off UNUSEDSIGNAL */
  atl_pkg::atl_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cpl_data.valid    = 1'b0;
  assign cpl_data.sop      = 1'b0;
  assign cpl_data.eop      = 1'b0;
  assign cpl_data.vc       = 1'b0;
  assign cpl_data.beats_m1 = '0;
  assign cpl_data.hdr      = '0;
  assign cpl_data.data     = '0;
  assign cpl_data.be       = '0;
  assign inb.ready         = 1'b1;
  assign pwr.completer_busy = 1'b0;

  atl_core #(
      .HAS_COMPLETER(1'b0)
  ) u_core (
      .clk             (clk),
      .rst_copy_n      (rst_copy_n),
      .port_en         (port_en),
      .src_node        (src_node),
      .s_axi           (s_axi),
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
      .irq             (irq),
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
      .cpl_data        (cpl_data),
      .inb             (inb),
      .timebase        (timebase),
      .pwr             (pwr),
      .cfg             (cfg),
      .evt_completer   ('0)
  );

endmodule

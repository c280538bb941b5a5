// Unit testbench wrapper: atl_completer with its interfaces brought out flat
module tb_atl_completer (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] local_base,
    input  logic [15:0] local_epoch_ticks,
    input  logic [ 9:0] src_node,
    input  logic        tick,
    input  logic        lp_block,
    output logic        completer_busy,
    output logic        cpl_local_timeout,
    output logic [ 1:0] cpl_late_dropped,

    input  logic         inb_valid,
    output logic         inb_ready,
    input  logic         inb_sop,
    input  logic         inb_eop,
    input  logic [  1:0] inb_beats_m1,
    input  logic [127:0] inb_hdr,
    input  logic [511:0] inb_data,
    input  logic [ 63:0] inb_be,

    output logic         cpl_valid,
    input  logic         cpl_ready,
    output logic         cpl_sop,
    output logic         cpl_eop,
    output logic [  1:0] cpl_beats_m1,
    output logic [127:0] cpl_hdr,
    output logic [511:0] cpl_data,
    output logic [ 63:0] cpl_be,

    output logic [  7:0] m_axi_awid,
    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_awlock,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [511:0] m_axi_wdata,
    output logic [ 63:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  7:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    output logic [  7:0] m_axi_arid,
    output logic [ 63:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arlock,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [  7:0] m_axi_rid,
    input  logic [511:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready
);

  atl_pkg::atl_cfg_t cfg;
  atl_pkg::atl_evt_t evt;
  logic              unit_rst_n;
  logic              port_en;

  // Registered reset, as at the top
  atl_reset #(
      .COPIES(1)
  ) u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_copy_n(unit_rst_n),
      .port_en   (port_en)
  );

  atl_tick_if tick_if ();
  atl_msg_if inb ();
  atl_msg_if cpl ();
  atl_axi_if m_axi ();
  atl_pwr_if pwr ();

  always_comb begin
    cfg = '0;
    cfg.local_base = local_base;
    cfg.local_epoch_ticks = local_epoch_ticks;
  end

  assign tick_if.tick      = tick;
  assign pwr.lp_block      = lp_block;
  assign pwr.axi_activity  = 1'b0;
  assign pwr.ingress_busy  = 1'b0;
  assign pwr.rob_busy      = 1'b0;
  assign pwr.drain_busy    = 1'b0;
  assign completer_busy    = pwr.completer_busy;
  assign cpl_local_timeout = evt.cpl_local_timeout;
  assign cpl_late_dropped  = evt.cpl_late_dropped;

  assign inb.valid         = inb_valid;
  assign inb_ready         = inb.ready;
  assign inb.sop           = inb_sop;
  assign inb.eop           = inb_eop;
  assign inb.vc            = 1'b0;
  assign inb.beats_m1      = inb_beats_m1;
  assign inb.hdr           = inb_hdr;
  assign inb.data          = inb_data;
  assign inb.be            = inb_be;

  assign cpl_valid         = cpl.valid;
  assign cpl.ready         = cpl_ready;
  assign cpl_sop           = cpl.sop;
  assign cpl_eop           = cpl.eop;
  assign cpl_beats_m1      = cpl.beats_m1;
  assign cpl_hdr           = cpl.hdr;
  assign cpl_data          = cpl.data;
  assign cpl_be            = cpl.be;

  assign m_axi_awid        = m_axi.awid;
  assign m_axi_awaddr      = m_axi.awaddr;
  assign m_axi_awlen       = m_axi.awlen;
  assign m_axi_awsize      = m_axi.awsize;
  assign m_axi_awburst     = m_axi.awburst;
  assign m_axi_awlock      = m_axi.awlock;
  assign m_axi_awcache     = m_axi.awcache;
  assign m_axi_awprot      = m_axi.awprot;
  assign m_axi_awvalid     = m_axi.awvalid;
  assign m_axi.awready     = m_axi_awready;
  assign m_axi_wdata       = m_axi.wdata;
  assign m_axi_wstrb       = m_axi.wstrb;
  assign m_axi_wlast       = m_axi.wlast;
  assign m_axi_wvalid      = m_axi.wvalid;
  assign m_axi.wready      = m_axi_wready;
  assign m_axi.bid         = m_axi_bid;
  assign m_axi.bresp       = m_axi_bresp;
  assign m_axi.buser       = '0;
  assign m_axi.bvalid      = m_axi_bvalid;
  assign m_axi_bready      = m_axi.bready;
  assign m_axi_arid        = m_axi.arid;
  assign m_axi_araddr      = m_axi.araddr;
  assign m_axi_arlen       = m_axi.arlen;
  assign m_axi_arsize      = m_axi.arsize;
  assign m_axi_arburst     = m_axi.arburst;
  assign m_axi_arlock      = m_axi.arlock;
  assign m_axi_arcache     = m_axi.arcache;
  assign m_axi_arprot      = m_axi.arprot;
  assign m_axi_arvalid     = m_axi.arvalid;
  assign m_axi.arready     = m_axi_arready;
  assign m_axi.rid         = m_axi_rid;
  assign m_axi.rdata       = m_axi_rdata;
  assign m_axi.rresp       = m_axi_rresp;
  assign m_axi.ruser       = '0;
  assign m_axi.rlast       = m_axi_rlast;
  assign m_axi.rvalid      = m_axi_rvalid;
  assign m_axi_rready      = m_axi.rready;

  atl_completer u_dut (
      .clk     (clk),
      .rst_n   (unit_rst_n),
      .port_en (port_en),
      .cfg     (cfg),
      .src_node(src_node),
      .tick    (tick_if),
      .inb     (inb),
      .cpl_data(cpl),
      .m_axi   (m_axi),
      .pwr     (pwr),
      .evt     (evt)
  );

endmodule

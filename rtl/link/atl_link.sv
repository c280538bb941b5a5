// Link interface of the port: TX lanes and credits, RX queues and credit
// return, and the low-power handshake. tl_ready is a flop loaded from port_en,
// so it drops at the first edge of a reset and rises one cycle after the unit
// leaves it, and from then on both sides hand out their receive depth as
// credits. In the requester build inbound requests are dropped and counted.
module atl_link #(
    parameter  bit          HAS_COMPLETER = 1'b0,
    parameter  int unsigned RX_DEPTH_VC0  = 32,
    parameter  int unsigned RX_DEPTH_VC1  = 64,
    parameter  int unsigned TX_CREDIT_W   = 8,
    parameter  int unsigned DATA_W        = atl_pkg::DATA_W,
    localparam int unsigned STRB_W        = DATA_W / 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              port_en,
    // Only idle_cycles is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input atl_pkg::atl_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                             tl_tx_d_valid,
    output logic                             tl_tx_d_sop,
    output logic                             tl_tx_d_eop,
    output logic                             tl_tx_d_vc,
    output logic [       atl_pkg::HDR_W-1:0] tl_tx_d_hdr,
    output logic [               DATA_W-1:0] tl_tx_d_data,
    output logic [               STRB_W-1:0] tl_tx_d_be,
    output logic                             tl_tx_h_valid,
    output logic [       atl_pkg::HDR_W-1:0] tl_tx_h_hdr,
    input  logic [atl_pkg::CREDIT_INC_W-1:0] lk_tx_credit_vc0,
    input  logic [atl_pkg::CREDIT_INC_W-1:0] lk_tx_credit_vc1,

    input  logic                             lk_rx_d_valid,
    input  logic                             lk_rx_d_sop,
    input  logic                             lk_rx_d_eop,
    input  logic                             lk_rx_d_vc,
    input  logic [       atl_pkg::HDR_W-1:0] lk_rx_d_hdr,
    input  logic [               DATA_W-1:0] lk_rx_d_data,
    input  logic [               STRB_W-1:0] lk_rx_d_be,
    input  logic                             lk_rx_h_valid,
    input  logic [       atl_pkg::HDR_W-1:0] lk_rx_h_hdr,
    output logic [atl_pkg::CREDIT_INC_W-1:0] tl_rx_credit_vc0,
    output logic [atl_pkg::CREDIT_INC_W-1:0] tl_rx_credit_vc1,

    output logic tl_ready,
    output logic lp_req,
    input  logic lp_ack,

           atl_msg_if.sink        req_hdr,
           atl_msg_if.sink        req_data,
           atl_msg_if.sink        cpl_data,
           atl_msg_if.source      rsp,
           atl_msg_if.source      inb,
           atl_tagstate_if.client tagstate,
           atl_pwr_if.link        pwr,
    output atl_pkg::atl_evt_t     evt
);

  logic tx_busy;
  logic rx_empty;
  logic rx_credit_owed;
  logic rx_dropped;
  logic rx_beat;
  logic quiet;
  logic ready_q;
  logic wake;
  logic lp_block;

  // Ready flop. The lane logic inside the unit reads this same flop, so a
  // beat is taken only in a cycle in which the link layer saw tl_ready high.
  always_ff @(posedge clk) begin
    if (!port_en) begin
      ready_q <= 1'b0;
    end else if (!ready_q) begin
      ready_q <= 1'b1;
    end
  end

  assign tl_ready = ready_q;

  atl_link_tx #(
      .HAS_COMPLETER(HAS_COMPLETER),
      .CREDIT_W     (TX_CREDIT_W),
      .DATA_W       (DATA_W)
  ) u_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_en         (port_en),
      .tl_ready        (ready_q),
      .block           (lp_block),
      .req_hdr         (req_hdr),
      .req_data        (req_data),
      .cpl_data        (cpl_data),
      .lk_tx_credit_vc0(lk_tx_credit_vc0),
      .lk_tx_credit_vc1(lk_tx_credit_vc1),
      .tl_tx_d_valid   (tl_tx_d_valid),
      .tl_tx_d_sop     (tl_tx_d_sop),
      .tl_tx_d_eop     (tl_tx_d_eop),
      .tl_tx_d_vc      (tl_tx_d_vc),
      .tl_tx_d_hdr     (tl_tx_d_hdr),
      .tl_tx_d_data    (tl_tx_d_data),
      .tl_tx_d_be      (tl_tx_d_be),
      .tl_tx_h_valid   (tl_tx_h_valid),
      .tl_tx_h_hdr     (tl_tx_h_hdr),
      .busy            (tx_busy)
  );

  atl_link_rx #(
      .HAS_COMPLETER(HAS_COMPLETER),
      .RX_DEPTH_VC0 (RX_DEPTH_VC0),
      .RX_DEPTH_VC1 (RX_DEPTH_VC1),
      .DATA_W       (DATA_W)
  ) u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_en         (port_en),
      .tl_ready        (ready_q),
      .block           (lp_block),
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
      .rsp             (rsp),
      .inb             (inb),
      .empty           (rx_empty),
      .credit_owed     (rx_credit_owed),
      .dropped         (rx_dropped)
  );

  // Idle and wake conditions
  assign rx_beat = lk_rx_d_valid | lk_rx_h_valid;
  assign quiet = ready_q & ~tagstate.any_busy & ~pwr.ingress_busy & ~pwr.rob_busy &
      ~pwr.drain_busy & ~pwr.completer_busy & ~pwr.axi_activity & ~rx_beat & rx_empty &
      ~rx_credit_owed & ~tx_busy;
  // A drain started in low power must wake the link, because its marker is
  // allocated like a request and nothing is allocated while lp_block is high
  assign wake = pwr.axi_activity | rx_beat | ~rx_empty | pwr.completer_busy | pwr.drain_busy |
      tx_busy;

  atl_link_pwr u_pwr (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_en    (port_en),
      .idle_cycles(cfg.idle_cycles),
      .quiet      (quiet),
      .wake       (wake),
      .lp_ack     (lp_ack),
      .lp_req     (lp_req),
      .lp_block   (lp_block)
  );

  assign pwr.lp_block = lp_block;

  always_comb begin
    evt = '0;
    evt.inbound_dropped = rx_dropped;
  end

endmodule

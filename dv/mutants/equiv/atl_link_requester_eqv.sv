// The link as the requester build instantiates it: no completer, and nothing
// reads the inbound port. Data and queues are cut down to keep the proof small.
module atl_link_requester_eqv #(
    localparam int unsigned DATA_W = 8,
    localparam int unsigned DEPTH  = 4,
    localparam int unsigned STRB_W = DATA_W / 8,
    localparam int unsigned HDR_W  = $bits(atl_pkg::atl_hdr_t),
    localparam int unsigned LEN_W  = atl_pkg::LEN_W,
    localparam int unsigned TAGS   = 8,
    localparam int unsigned INC_W  = atl_pkg::CREDIT_INC_W
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   port_en,
    input  atl_pkg::atl_cfg_t                      cfg,
    output logic                                   tl_tx_d_valid,
    output logic                                   tl_tx_d_sop,
    output logic                                   tl_tx_d_eop,
    output logic                                   tl_tx_d_vc,
    output logic              [atl_pkg::HDR_W-1:0] tl_tx_d_hdr,
    output logic              [        DATA_W-1:0] tl_tx_d_data,
    output logic              [        STRB_W-1:0] tl_tx_d_be,
    output logic                                   tl_tx_h_valid,
    output logic              [atl_pkg::HDR_W-1:0] tl_tx_h_hdr,
    input  logic              [         INC_W-1:0] lk_tx_credit_vc0,
    input  logic              [         INC_W-1:0] lk_tx_credit_vc1,
    input  logic                                   lk_rx_d_valid,
    input  logic                                   lk_rx_d_sop,
    input  logic                                   lk_rx_d_eop,
    input  logic                                   lk_rx_d_vc,
    input  logic              [atl_pkg::HDR_W-1:0] lk_rx_d_hdr,
    input  logic              [        DATA_W-1:0] lk_rx_d_data,
    input  logic              [        STRB_W-1:0] lk_rx_d_be,
    input  logic                                   lk_rx_h_valid,
    input  logic              [atl_pkg::HDR_W-1:0] lk_rx_h_hdr,
    output logic              [         INC_W-1:0] tl_rx_credit_vc0,
    output logic              [         INC_W-1:0] tl_rx_credit_vc1,
    output logic                                   tl_ready,
    output logic                                   lp_req,
    input  logic                                   lp_ack,
    input  logic              [               1:0] lane_valid,
    input  logic              [               1:0] lane_sop,
    input  logic              [               1:0] lane_eop,
    input  logic              [               1:0] lane_vc,
    input  logic              [       2*LEN_W-1:0] lane_beats_m1,
    input  logic              [       2*HDR_W-1:0] lane_hdr,
    input  logic              [      2*DATA_W-1:0] lane_data,
    input  logic              [      2*STRB_W-1:0] lane_be,
    output logic              [               1:0] lane_ready,
    output logic                                   rsp_valid,
    input  logic                                   rsp_ready,
    output logic                                   rsp_sop,
    output logic                                   rsp_eop,
    output logic                                   rsp_vc,
    output logic              [         LEN_W-1:0] rsp_beats_m1,
    output logic              [         HDR_W-1:0] rsp_hdr,
    output logic              [        DATA_W-1:0] rsp_data,
    output logic              [        STRB_W-1:0] rsp_be,
    input  logic              [          TAGS-1:0] live,
    input  logic              [          TAGS-1:0] quarantined,
    input  logic                                   any_live,
    input  logic                                   any_quarantined,
    input  logic                                   any_busy,
    input  logic                                   axi_activity,
    input  logic                                   ingress_busy,
    input  logic                                   rob_busy,
    input  logic                                   drain_busy,
    output logic                                   lp_block,
    output atl_pkg::atl_evt_t                      evt
);

  atl_msg_if #(.DATA_W(DATA_W)) req_hdr ();
  atl_msg_if #(.DATA_W(DATA_W)) req_data ();
  atl_msg_if #(.DATA_W(DATA_W)) cpl_data ();
  atl_msg_if #(.DATA_W(DATA_W)) rsp ();
  atl_msg_if #(.DATA_W(DATA_W)) inb ();
  atl_tagstate_if #(.NUM_TAGS(TAGS)) tagstate ();
  atl_pwr_if pwr ();

  // Request header lane 0, data lane 1
  assign req_hdr.valid            = lane_valid[0];
  assign req_hdr.sop              = lane_sop[0];
  assign req_hdr.eop              = lane_eop[0];
  assign req_hdr.vc               = lane_vc[0];
  assign req_hdr.beats_m1         = lane_beats_m1[0+:LEN_W];
  assign req_hdr.hdr              = lane_hdr[0+:HDR_W];
  assign req_hdr.data             = lane_data[0+:DATA_W];
  assign req_hdr.be               = lane_be[0+:STRB_W];
  assign req_data.valid           = lane_valid[1];
  assign req_data.sop             = lane_sop[1];
  assign req_data.eop             = lane_eop[1];
  assign req_data.vc              = lane_vc[1];
  assign req_data.beats_m1        = lane_beats_m1[LEN_W+:LEN_W];
  assign req_data.hdr             = lane_hdr[HDR_W+:HDR_W];
  assign req_data.data            = lane_data[DATA_W+:DATA_W];
  assign req_data.be              = lane_be[STRB_W+:STRB_W];
  assign lane_ready               = {req_data.ready, req_hdr.ready};

  // Tie-offs of the requester top
  assign cpl_data.valid           = 1'b0;
  assign cpl_data.sop             = 1'b0;
  assign cpl_data.eop             = 1'b0;
  assign cpl_data.vc              = 1'b0;
  assign cpl_data.beats_m1        = '0;
  assign cpl_data.hdr             = '0;
  assign cpl_data.data            = '0;
  assign cpl_data.be              = '0;
  assign inb.ready                = 1'b1;
  assign pwr.completer_busy       = 1'b0;

  // Responses to the matcher
  assign rsp_valid                = rsp.valid;
  assign rsp.ready                = rsp_ready;
  assign rsp_sop                  = rsp.sop;
  assign rsp_eop                  = rsp.eop;
  assign rsp_vc                   = rsp.vc;
  assign rsp_beats_m1             = rsp.beats_m1;
  assign rsp_hdr                  = rsp.hdr;
  assign rsp_data                 = rsp.data;
  assign rsp_be                   = rsp.be;

  // Tag state and power inputs
  assign tagstate.live            = live;
  assign tagstate.quarantined     = quarantined;
  assign tagstate.any_live        = any_live;
  assign tagstate.any_quarantined = any_quarantined;
  assign tagstate.any_busy        = any_busy;
  assign pwr.axi_activity         = axi_activity;
  assign pwr.ingress_busy         = ingress_busy;
  assign pwr.rob_busy             = rob_busy;
  assign pwr.drain_busy           = drain_busy;
  assign lp_block                 = pwr.lp_block;

  atl_link #(
      .HAS_COMPLETER(1'b0),
      .RX_DEPTH_VC0 (DEPTH),
      .RX_DEPTH_VC1 (DEPTH),
      .DATA_W       (DATA_W)
  ) u_link (
      .clk             (clk),
      .rst_n           (rst_n),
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

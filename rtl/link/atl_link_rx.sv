// Receive side of the link port: one queue per VC and the credit return.
// Every beat popped from a queue gives one credit back, and the full depth of
// each queue is owed from reset, so it goes out as soon as tl_ready is high.
module atl_link_rx #(
    parameter  bit          HAS_COMPLETER = 1'b1,
    parameter  int unsigned RX_DEPTH_VC0  = 32,
    parameter  int unsigned RX_DEPTH_VC1  = 64,
    parameter  int unsigned DATA_W        = atl_pkg::DATA_W,
    localparam int unsigned STRB_W        = DATA_W / 8,
    localparam int unsigned CNT0_W        = $clog2(RX_DEPTH_VC0 + 3),
    localparam int unsigned CNT1_W        = $clog2(RX_DEPTH_VC1 + 3)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         tl_ready,
    input  logic                                         block,
    input  logic                                         lk_rx_d_valid,
    input  logic                                         lk_rx_d_sop,
    input  logic                                         lk_rx_d_eop,
    input  logic                                         lk_rx_d_vc,
    input  logic             [       atl_pkg::HDR_W-1:0] lk_rx_d_hdr,
    input  logic             [               DATA_W-1:0] lk_rx_d_data,
    input  logic             [               STRB_W-1:0] lk_rx_d_be,
    input  logic                                         lk_rx_h_valid,
    input  logic             [       atl_pkg::HDR_W-1:0] lk_rx_h_hdr,
    output logic             [atl_pkg::CREDIT_INC_W-1:0] tl_rx_credit_vc0,
    output logic             [atl_pkg::CREDIT_INC_W-1:0] tl_rx_credit_vc1,
           atl_msg_if.source                             rsp,
           atl_msg_if.source                             inb,
    output logic                                         empty,
    output logic                                         credit_owed,
    output logic                                         dropped
);

  import atl_pkg::*;

  localparam int unsigned ENTRY_W = 2 + HDR_W + DATA_W + STRB_W;
  localparam int unsigned OWED0_W = $clog2(RX_DEPTH_VC0 + 1);
  localparam int unsigned OWED1_W = $clog2(RX_DEPTH_VC1 + 1);

  typedef struct packed {
    logic              sop;
    logic              eop;
    atl_hdr_t          hdr;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] be;
  } entry_t;

  // Beats of a message from its header; an error read response has one beat
  function automatic logic [LEN_W-1:0] beats_m1_of(msg_type_e mtype, rsp_status_e status,
                                                   logic [LEN_W-1:0] len);
    logic [LEN_W-1:0] beats_m1;
    beats_m1 = '0;
    if (mtype == MSG_WR_REQ) begin
      beats_m1 = len;
    end else if ((mtype == MSG_RD_RSP) && (status == RSP_OKAY)) begin
      beats_m1 = len;
    end
    return beats_m1;
  endfunction

  entry_t              data_entry;
  entry_t              hdr_entry;
  entry_t              hdr_lane_mask;
  entry_t              vc0_head;
  entry_t              vc1_head;
  logic                vc0_data_in;
  logic                vc0_hdr_in;
  logic                vc1_data_in;
  logic                vc0_valid;
  logic                vc0_ready;
  logic                vc1_valid;
  logic                vc0_pop;
  logic   [CNT0_W-1:0] count_vc0;
  logic   [CNT1_W-1:0] count_vc1;
  logic                vc1_pop;

  assign data_entry = '{
          sop: lk_rx_d_sop,
          eop: lk_rx_d_eop,
          hdr: atl_hdr_t'(lk_rx_d_hdr),
          data: lk_rx_d_data,
          be: lk_rx_d_be
      };
  assign hdr_entry = '{sop: 1'b1, eop: 1'b1, hdr: atl_hdr_t'(lk_rx_h_hdr), data: '0, be: '0};

  // A header-lane entry writes only its header and flags to save RAM power
  assign hdr_lane_mask = '{sop: 1'b1, eop: 1'b1, hdr: '1, data: '0, be: '0};

  assign vc0_data_in = tl_ready & lk_rx_d_valid & (lk_rx_d_vc == 1'(VC_REQ));
  assign vc1_data_in = tl_ready & lk_rx_d_valid & (lk_rx_d_vc == 1'(VC_RSP));
  assign vc0_hdr_in = tl_ready & lk_rx_h_valid;

  // Queues
  atl_link_rxq #(
      .DEPTH(RX_DEPTH_VC0),
      .WIDTH(ENTRY_W)
  ) u_vc0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in0_valid(vc0_data_in),
      .in0_data (data_entry),
      .in0_mask ({ENTRY_W{1'b1}}),
      .in1_valid(vc0_hdr_in),
      .in1_data (hdr_entry),
      .in1_mask (hdr_lane_mask),
      .out_valid(vc0_valid),
      .out_ready(vc0_ready),
      .out_data (vc0_head),
      .count    (count_vc0)
  );

  atl_link_rxq #(
      .DEPTH(RX_DEPTH_VC1),
      .WIDTH(ENTRY_W)
  ) u_vc1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in0_valid(vc1_data_in),
      .in0_data (data_entry),
      .in0_mask ({ENTRY_W{1'b1}}),
      .in1_valid(1'b0),
      .in1_data (data_entry),
      .in1_mask ({ENTRY_W{1'b1}}),
      .out_valid(vc1_valid),
      .out_ready(rsp.ready),
      .out_data (vc1_head),
      .count    (count_vc1)
  );

  // Responses to the matcher
  assign rsp.valid    = vc1_valid;
  assign rsp.sop      = vc1_head.sop;
  assign rsp.eop      = vc1_head.eop;
  assign rsp.vc       = 1'(VC_RSP);
  assign rsp.beats_m1 = beats_m1_of(vc1_head.hdr.mtype, vc1_head.hdr.status, vc1_head.hdr.len);
  assign rsp.hdr      = vc1_head.hdr;
  assign rsp.data     = vc1_head.data;
  assign rsp.be       = vc1_head.be;
  assign vc1_pop      = vc1_valid & rsp.ready;

  // Requests to the completer, or dropped in the requester build
  if (HAS_COMPLETER) begin : g_inbound
    assign inb.valid    = vc0_valid;
    assign inb.sop      = vc0_head.sop;
    assign inb.eop      = vc0_head.eop;
    assign inb.vc       = 1'(VC_REQ);
    assign inb.beats_m1 = beats_m1_of(vc0_head.hdr.mtype, vc0_head.hdr.status, vc0_head.hdr.len);
    assign inb.hdr      = vc0_head.hdr;
    assign inb.data     = vc0_head.data;
    assign inb.be       = vc0_head.be;
    assign vc0_ready    = inb.ready;
    assign dropped      = 1'b0;
  end else begin : g_drop
    assign inb.valid    = 1'b0;
    assign inb.sop      = 1'b0;
    assign inb.eop      = 1'b0;
    assign inb.vc       = 1'(VC_REQ);
    assign inb.beats_m1 = '0;
    assign inb.hdr      = '0;
    assign inb.data     = '0;
    assign inb.be       = '0;
    assign vc0_ready    = 1'b1;
    assign dropped      = vc0_valid & vc0_head.sop;
  end
  assign vc0_pop = vc0_valid & vc0_ready;

  // Credit return
  logic [OWED0_W-1:0] owed_vc0;
  logic [OWED1_W-1:0] owed_vc1;
  logic [        1:0] give_vc0;
  logic [        1:0] give_vc1;
  logic               give_open;

  assign give_open = tl_ready & ~block;
  assign give_vc0  = !give_open ? 2'd0 : (owed_vc0 >= OWED0_W'(2)) ? 2'd2 : 2'(owed_vc0);
  assign give_vc1  = !give_open ? 2'd0 : (owed_vc1 >= OWED1_W'(2)) ? 2'd2 : 2'(owed_vc1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_vc0 <= OWED0_W'(RX_DEPTH_VC0);
      owed_vc1 <= OWED1_W'(RX_DEPTH_VC1);
    end else begin
      if ((give_vc0 != '0) || vc0_pop) begin
        owed_vc0 <= owed_vc0 - OWED0_W'(give_vc0) + OWED0_W'(vc0_pop);
      end
      if ((give_vc1 != '0) || vc1_pop) begin
        owed_vc1 <= owed_vc1 - OWED1_W'(give_vc1) + OWED1_W'(vc1_pop);
      end
    end
  end

  assign tl_rx_credit_vc0 = give_vc0;
  assign tl_rx_credit_vc1 = give_vc1;
  assign credit_owed      = (owed_vc0 != '0) | (owed_vc1 != '0);
  assign empty            = (count_vc0 == '0) & (count_vc1 == '0);

endmodule

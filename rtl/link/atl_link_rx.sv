// Receive side of the link port: one queue per VC and the credit return.
// Every beat popped from a queue gives one credit back, and the full depth of
// each queue is owed from reset, so it goes out as soon as tl_ready is high.
// Each queue stores only the header fields that its reader uses. A message of
// several beats is passed on only once its last beat is in, so its reader
// gets the real beat count with the first beat.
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
    input  logic                                         port_en,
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

  localparam int unsigned OWED0_W = $clog2(RX_DEPTH_VC0 + 1);
  localparam int unsigned OWED1_W = $clog2(RX_DEPTH_VC1 + 1);

  // Queue entries hold only the fields that their reader uses, because a RAM
  // column that nothing reads is still built and then removed by synthesis.
  // Both readers use the message fields and the type, the matcher adds the
  // status and the completer the request fields. Neither reads the destination.
  // The matcher reads no request field of a response, and no byte enables.
  typedef struct packed {
    rsp_status_e     status;
    atl_msg_fields_t msg;
    msg_type_e       mtype;
  } rsp_fields_t;

  typedef struct packed {
    logic              eop;
    rsp_fields_t       hdr;
    logic [DATA_W-1:0] data;
  } rsp_entry_t;

  typedef struct packed {
    logic [HDR_ADDR_W-1:0] addr;
    logic [PROT_W-1:0]     prot;
    logic [CLASS_W-1:0]    tclass;
    atl_msg_fields_t       msg;
    msg_type_e             mtype;
  } req_fields_t;

  typedef struct packed {
    logic              eop;
    req_fields_t       hdr;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] be;
  } req_entry_t;

  // A message whose framing is broken goes on with a type that no reader
  // knows, so the matcher counts it as malformed and the completer drops it.
  // Its header cannot be trusted, so it must never reach the table.
  localparam msg_type_e MSG_BROKEN = msg_type_e'(3'd7);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic req_fields_t req_fields_of(atl_hdr_t hdr);
    req_fields_t fields;
    fields.addr   = hdr.addr;
    fields.prot   = hdr.prot;
    fields.tclass = hdr.tclass;
    fields.msg    = unpack_msg_fields(hdr);
    fields.mtype  = hdr.mtype;
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  atl_hdr_t                data_hdr;
  atl_hdr_t                lane_hdr;
  logic                    vc0_data_in;
  logic                    vc0_hdr_in;
  logic                    vc1_data_in;
  logic                    vc0_valid;
  logic                    vc0_pop;
  logic       [CNT0_W-1:0] count_vc0;
  logic       [CNT1_W-1:0] count_vc1;
  logic                    vc1_valid;
  logic                    vc1_pop;
  logic                    vc1_start;
  logic                    vc1_broken;
  logic       [ LEN_W-1:0] vc1_beats_m1;
  rsp_entry_t              vc1_entry;
  rsp_entry_t              vc1_head;

  assign data_hdr = atl_hdr_t'(lk_rx_d_hdr);
  assign lane_hdr = atl_hdr_t'(lk_rx_h_hdr);

  assign vc0_data_in = tl_ready & lk_rx_d_valid & (lk_rx_d_vc == 1'(VC_REQ));
  assign vc1_data_in = tl_ready & lk_rx_d_valid & (lk_rx_d_vc == 1'(VC_RSP));
  assign vc0_hdr_in = tl_ready & lk_rx_h_valid;

  // Responses to the matcher, each with its real beat count. The matcher
  // compares that count with the request, so a response whose beats do not
  // fit is judged by the table like any other misfit.
  assign vc1_entry = '{
          eop: lk_rx_d_eop,
          hdr: '{
              status: data_hdr.status,
              msg: unpack_msg_fields(data_hdr),
              mtype: data_hdr.mtype
          },
          data: lk_rx_d_data
      };

  atl_link_rxq #(
      .DEPTH      (RX_DEPTH_VC1),
      .WIDTH      ($bits(rsp_entry_t)),
      .CHECK_BEATS(1'b1)
  ) u_vc1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .in0_valid   (vc1_data_in),
      .in0_sop     (lk_rx_d_sop),
      .in0_eop     (lk_rx_d_eop),
      .in0_want    ('0),
      .in0_data    (vc1_entry),
      .in0_mask    ({$bits(rsp_entry_t) {1'b1}}),
      .in1_valid   (1'b0),
      .in1_broken  (1'b0),
      .in1_data    (vc1_entry),
      .in1_mask    ({$bits(rsp_entry_t) {1'b1}}),
      .out_valid   (vc1_valid),
      .out_ready   (rsp.ready),
      .out_start   (vc1_start),
      .out_broken  (vc1_broken),
      .out_beats_m1(vc1_beats_m1),
      .out_data    (vc1_head),
      .count       (count_vc1)
  );

  always_comb begin
    rsp.hdr        = pack_msg_fields(vc1_head.hdr.msg);
    rsp.hdr.status = vc1_head.hdr.status;
    rsp.hdr.mtype  = vc1_broken ? MSG_BROKEN : vc1_head.hdr.mtype;
  end

  assign rsp.valid = vc1_valid;
  assign rsp.sop = vc1_start;
  assign rsp.eop = vc1_head.eop;
  assign rsp.vc = 1'(VC_RSP);
  assign rsp.beats_m1 = vc1_beats_m1;
  assign rsp.data = vc1_head.data;
  assign rsp.be = '0;
  assign vc1_pop = vc1_valid & rsp.ready;

  // Requests to the completer, or dropped in the requester build
  if (HAS_COMPLETER) begin : g_inbound
    req_entry_t             data_entry;
    req_entry_t             lane_entry;
    req_entry_t             lane_mask;
    req_entry_t             head;
    logic                   head_start;
    logic                   head_broken;
    logic       [LEN_W-1:0] head_beats_m1;
    logic       [LEN_W-1:0] want_beats_m1;
    logic                   lane_write;

    assign data_entry = '{
            eop: lk_rx_d_eop,
            hdr: req_fields_of(data_hdr),
            data: lk_rx_d_data,
            be: lk_rx_d_be
        };
    assign lane_entry = '{eop: 1'b1, hdr: req_fields_of(lane_hdr), data: '0, be: '0};

    // A header-lane entry writes only its header and flags to save RAM power.
    // Its data columns are stale, so a write request there has no data and
    // counts as broken.
    assign lane_mask = '{eop: 1'b1, hdr: '1, data: '0, be: '0};
    assign lane_write = (lane_hdr.mtype == MSG_WR_REQ);

    // The completer takes a write's beats from its len, so the queue marks a
    // request whose real beats differ from its header broken too, and the
    // completer drops it whole
    assign want_beats_m1 = (data_hdr.mtype == MSG_WR_REQ) ? data_hdr.len : '0;

    atl_link_rxq #(
        .DEPTH      (RX_DEPTH_VC0),
        .WIDTH      ($bits(req_entry_t)),
        .CHECK_BEATS(1'b1),
        .CHECK_FIT  (1'b1)
    ) u_vc0 (
        .clk         (clk),
        .rst_n       (rst_n),
        .in0_valid   (vc0_data_in),
        .in0_sop     (lk_rx_d_sop),
        .in0_eop     (lk_rx_d_eop),
        .in0_want    (want_beats_m1),
        .in0_data    (data_entry),
        .in0_mask    ({$bits(req_entry_t) {1'b1}}),
        .in1_valid   (vc0_hdr_in),
        .in1_broken  (lane_write),
        .in1_data    (lane_entry),
        .in1_mask    (lane_mask),
        .out_valid   (vc0_valid),
        .out_ready   (inb.ready),
        .out_start   (head_start),
        .out_broken  (head_broken),
        .out_beats_m1(head_beats_m1),
        .out_data    (head),
        .count       (count_vc0)
    );

    always_comb begin
      inb.hdr        = pack_msg_fields(head.hdr.msg);
      inb.hdr.mtype  = head_broken ? MSG_BROKEN : head.hdr.mtype;
      inb.hdr.addr   = head.hdr.addr;
      inb.hdr.prot   = head.hdr.prot;
      inb.hdr.tclass = head.hdr.tclass;
    end

    assign inb.valid    = vc0_valid;
    assign inb.sop      = head_start;
    assign inb.eop      = head.eop;
    assign inb.vc       = 1'(VC_REQ);
    assign inb.beats_m1 = head_beats_m1;
    assign inb.data     = head.data;
    assign inb.be       = head.be;
    assign vc0_pop      = vc0_valid & inb.ready;
    assign dropped      = 1'b0;
  end else begin : g_drop
    // Only the first-beat flag is kept, to count each dropped message once
    logic head_sop;

    /* verilator lint_off PINCONNECTEMPTY */
    atl_link_rxq #(
        .DEPTH(RX_DEPTH_VC0),
        .WIDTH(1)
    ) u_vc0 (
        .clk         (clk),
        .rst_n       (rst_n),
        .in0_valid   (vc0_data_in),
        .in0_sop     (lk_rx_d_sop),
        .in0_eop     (lk_rx_d_eop),
        .in0_want    ('0),
        .in0_data    (lk_rx_d_sop),
        .in0_mask    (1'b1),
        .in1_valid   (vc0_hdr_in),
        .in1_broken  (1'b0),
        .in1_data    (1'b1),
        .in1_mask    (1'b1),
        .out_valid   (vc0_valid),
        .out_ready   (1'b1),
        .out_start   (),
        .out_broken  (),
        .out_beats_m1(),
        .out_data    (head_sop),
        .count       (count_vc0)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // A request's header fields and the header lane go unread here
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_request;
    assign unused_request = ^{lane_hdr, lk_rx_d_be};
    /* verilator lint_on UNUSEDSIGNAL */

    assign inb.valid      = 1'b0;
    assign inb.sop        = 1'b0;
    assign inb.eop        = 1'b0;
    assign inb.vc         = 1'(VC_REQ);
    assign inb.beats_m1   = '0;
    assign inb.hdr        = '0;
    assign inb.data       = '0;
    assign inb.be         = '0;
    assign vc0_pop        = vc0_valid;
    assign dropped        = vc0_valid & head_sop;
  end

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

  // Credit output flops, cleared by port_en at the first edge of a reset. A
  // credit given at that edge is lost, which is harmless because the owed
  // counts are reset to the full depth behind it.
  always_ff @(posedge clk) begin
    if (!port_en) begin
      tl_rx_credit_vc0 <= '0;
      tl_rx_credit_vc1 <= '0;
    end else begin
      if ((give_vc0 != '0) || (tl_rx_credit_vc0 != '0)) begin
        tl_rx_credit_vc0 <= give_vc0;
      end
      if ((give_vc1 != '0) || (tl_rx_credit_vc1 != '0)) begin
        tl_rx_credit_vc1 <= give_vc1;
      end
    end
  end

  assign credit_owed = (owed_vc0 != '0) | (owed_vc1 != '0) | (tl_rx_credit_vc0 != '0) |
      (tl_rx_credit_vc1 != '0);
  assign empty = (count_vc0 == '0) & (count_vc1 == '0);

endmodule

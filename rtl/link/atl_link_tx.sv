// Transmit side of the link port: credits per VC and the two lanes.
// A message starts only when its VC holds credits for every beat and its lane
// is free, and then owns the lane until its last beat. The data lane alternates
// between request writes and completer responses message by message.
module atl_link_tx #(
    parameter  bit          HAS_COMPLETER = 1'b1,
    parameter  int unsigned CREDIT_W      = 8,
    parameter  int unsigned DATA_W        = atl_pkg::DATA_W,
    localparam int unsigned STRB_W        = DATA_W / 8
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       port_en,
    input  logic                                       tl_ready,
    input  logic                                       block,
           atl_msg_if.sink                             req_hdr,
           atl_msg_if.sink                             req_data,
           atl_msg_if.sink                             cpl_data,
    input  logic           [atl_pkg::CREDIT_INC_W-1:0] lk_tx_credit_vc0,
    input  logic           [atl_pkg::CREDIT_INC_W-1:0] lk_tx_credit_vc1,
    output logic                                       tl_tx_d_valid,
    output logic                                       tl_tx_d_sop,
    output logic                                       tl_tx_d_eop,
    output logic                                       tl_tx_d_vc,
    output logic           [       atl_pkg::HDR_W-1:0] tl_tx_d_hdr,
    output logic           [               DATA_W-1:0] tl_tx_d_data,
    output logic           [               STRB_W-1:0] tl_tx_d_be,
    output logic                                       tl_tx_h_valid,
    output logic           [       atl_pkg::HDR_W-1:0] tl_tx_h_hdr,
    output logic                                       busy
);

  import atl_pkg::*;

  typedef enum logic [1:0] {
    OWNER_NONE = 2'd0,
    OWNER_REQ  = 2'd1,
    OWNER_CPL  = 2'd2
  } owner_e;

  // Header split by whether a request can set the field. Requests leave the
  // reserved field and the status at zero, and their type codes have the top
  // bit clear, which marks a response.
  typedef struct packed {
    logic [HDR_ADDR_W-1:0] addr;
    logic [PROT_W-1:0]     prot;
    logic [CLASS_W-1:0]    tclass;
    logic [NODE_W-1:0]     dst;
    atl_msg_fields_t       msg;
    logic [MSG_TYPE_W-2:0] mtype;
  } req_fields_t;

  typedef struct packed {
    logic [HDR_RESERVED_W-1:0] reserved;
    rsp_status_e               status;
    logic                      response;
  } rsp_fields_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic req_fields_t req_fields_of(atl_hdr_t hdr);
    req_fields_t fields;
    fields.addr   = hdr.addr;
    fields.prot   = hdr.prot;
    fields.tclass = hdr.tclass;
    fields.dst    = hdr.dst;
    fields.msg    = unpack_msg_fields(hdr);
    fields.mtype  = hdr.mtype[MSG_TYPE_W-2:0];
    return fields;
  endfunction

  function automatic rsp_fields_t rsp_fields_of(atl_hdr_t hdr);
    return '{reserved: hdr.reserved, status: hdr.status, response: hdr.mtype[MSG_TYPE_W-1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic atl_hdr_t hdr_of(req_fields_t req, rsp_fields_t rsp);
    atl_hdr_t hdr;
    hdr          = pack_msg_fields(req.msg);
    hdr.addr     = req.addr;
    hdr.reserved = rsp.reserved;
    hdr.prot     = req.prot;
    hdr.status   = rsp.status;
    hdr.tclass   = req.tclass;
    hdr.dst      = req.dst;
    hdr.mtype    = msg_type_e'({rsp.response, req.mtype});
    return hdr;
  endfunction

  owner_e                owner;
  logic   [CREDIT_W-1:0] credit_vc0;
  logic   [CREDIT_W-1:0] credit_vc1;
  logic                  cpl_turn;
  logic                  open;
  logic   [CREDIT_W-1:0] need_req;
  logic   [CREDIT_W-1:0] need_cpl;
  logic                  req_fits;
  logic                  cpl_fits;
  logic                  req_wants;
  logic                  cpl_wants;
  logic                  req_start_ok;
  logic                  cpl_start_ok;
  logic                  hdr_accept;
  logic                  req_accept;
  logic                  cpl_accept;
  logic                  req_start;
  logic                  cpl_start;
  logic                  data_load;
  logic   [CREDIT_W-1:0] take_vc0;
  logic   [CREDIT_W-1:0] take_vc1;
  logic   [CREDIT_W-1:0] give_vc0;
  logic   [CREDIT_W-1:0] give_vc1;

  assign open = tl_ready & ~block;

  // Start conditions from registered credits
  // A request write keeps one VC 0 credit back for the header lane, so both
  // lanes can start in one cycle without looking at each other's valid.
  assign need_req = CREDIT_W'(req_data.beats_m1) + CREDIT_W'(2);
  assign need_cpl = CREDIT_W'(cpl_data.beats_m1) + CREDIT_W'(1);
  assign req_fits = open && (owner == OWNER_NONE) && (credit_vc0 >= need_req);
  assign cpl_fits = HAS_COMPLETER && open && (owner == OWNER_NONE) && (credit_vc1 >= need_cpl);
  assign req_wants = req_data.valid & req_data.sop & req_fits;
  assign cpl_wants = cpl_data.valid & cpl_data.sop & cpl_fits;
  assign req_start_ok = req_fits & (~cpl_turn | ~cpl_wants);
  assign cpl_start_ok = cpl_fits & (cpl_turn | ~req_wants);

  assign req_hdr.ready = open && (credit_vc0 != '0);
  assign req_data.ready = (tl_ready && (owner == OWNER_REQ)) | req_start_ok;
  assign cpl_data.ready = HAS_COMPLETER && ((tl_ready && (owner == OWNER_CPL)) | cpl_start_ok);

  assign hdr_accept = req_hdr.valid & req_hdr.ready;
  assign req_accept = req_data.valid & req_data.ready;
  assign cpl_accept = cpl_data.valid & cpl_data.ready;
  assign req_start = req_accept & req_data.sop & (owner == OWNER_NONE);
  assign cpl_start = cpl_accept & cpl_data.sop & (owner == OWNER_NONE);
  assign data_load = req_accept | cpl_accept;

  // Credit counters
  assign take_vc0 = (req_start ? CREDIT_W'(req_data.beats_m1) + CREDIT_W'(1) : '0) +
      CREDIT_W'(hdr_accept);
  assign take_vc1 = cpl_start ? CREDIT_W'(cpl_data.beats_m1) + CREDIT_W'(1) : '0;
  assign give_vc0 = tl_ready ? CREDIT_W'(lk_tx_credit_vc0) : '0;
  assign give_vc1 = tl_ready ? CREDIT_W'(lk_tx_credit_vc1) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_vc0 <= '0;
      credit_vc1 <= '0;
    end else begin
      if (!tl_ready || (take_vc0 != give_vc0)) begin
        credit_vc0 <= tl_ready ? credit_vc0 + give_vc0 - take_vc0 : '0;
      end
      if (!tl_ready || (take_vc1 != give_vc1)) begin
        credit_vc1 <= tl_ready ? credit_vc1 + give_vc1 - take_vc1 : '0;
      end
    end
  end

  // Data lane ownership
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner    <= OWNER_NONE;
      cpl_turn <= 1'b0;
    end else begin
      if (req_accept) begin
        owner <= req_data.eop ? OWNER_NONE : OWNER_REQ;
      end else if (cpl_accept) begin
        owner <= cpl_data.eop ? OWNER_NONE : OWNER_CPL;
      end
      if (req_start | cpl_start) begin
        cpl_turn <= req_start;
      end
    end
  end

  // Output registers
  //
  // The valids are cleared by port_en rather than rst_n, so they drop at the
  // first edge of a reset. A message cut there is never finished.
  always_ff @(posedge clk) begin
    if (!port_en) begin
      tl_tx_d_valid <= 1'b0;
      tl_tx_h_valid <= 1'b0;
    end else begin
      if (data_load | tl_tx_d_valid) begin
        tl_tx_d_valid <= data_load;
      end
      if (hdr_accept | tl_tx_h_valid) begin
        tl_tx_h_valid <= hdr_accept;
      end
    end
  end

  // Header flops
  atl_hdr_t                         d_hdr;
  req_fields_t                      d_req_q;
  req_fields_t                      h_req_q;
  rsp_fields_t                      h_rsp_q;
  logic        [HDR_RESERVED_W-1:0] d_reserved_q;
  rsp_status_e                      d_status_q;
  logic                             d_response_q;

  assign d_hdr = req_accept ? req_data.hdr : cpl_data.hdr;

  always_ff @(posedge clk) begin
    if (data_load) begin
      tl_tx_d_sop  <= req_accept ? req_data.sop : cpl_data.sop;
      tl_tx_d_eop  <= req_accept ? req_data.eop : cpl_data.eop;
      d_req_q      <= req_fields_of(d_hdr);
      tl_tx_d_data <= req_accept ? req_data.data : cpl_data.data;
      tl_tx_d_be   <= req_accept ? req_data.be : cpl_data.be;
    end
    if (hdr_accept) begin
      h_req_q <= req_fields_of(req_hdr.hdr);
    end
  end

  // Fields that only ever load zero are reset: the reserved field, the response
  // fields of the header lane and, in the requester build, those of the data
  // lane and its VC. Synthesis ties such a flop to its value at power-up, and
  // without a reset the RTL would hold X there instead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_reserved_q <= '0;
      h_rsp_q      <= '0;
    end else begin
      if (data_load) begin
        d_reserved_q <= d_hdr.reserved;
      end
      if (hdr_accept) begin
        h_rsp_q <= rsp_fields_of(req_hdr.hdr);
      end
    end
  end

  if (HAS_COMPLETER) begin : g_rsp_data
    always_ff @(posedge clk) begin
      if (data_load) begin
        tl_tx_d_vc   <= req_accept ? 1'(VC_REQ) : 1'(VC_RSP);
        d_status_q   <= d_hdr.status;
        d_response_q <= d_hdr.mtype[MSG_TYPE_W-1];
      end
    end
  end else begin : g_req_data
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tl_tx_d_vc   <= 1'(VC_REQ);
        d_status_q   <= RSP_OKAY;
        d_response_q <= 1'b0;
      end else if (data_load) begin
        tl_tx_d_vc   <= req_accept ? 1'(VC_REQ) : 1'(VC_RSP);
        d_status_q   <= d_hdr.status;
        d_response_q <= d_hdr.mtype[MSG_TYPE_W-1];
      end
    end
  end

  assign tl_tx_d_hdr = hdr_of(
      d_req_q, '{reserved: d_reserved_q, status: d_status_q, response: d_response_q}
  );
  assign tl_tx_h_hdr = hdr_of(h_req_q, h_rsp_q);

  assign busy = req_hdr.valid | req_data.valid | (HAS_COMPLETER & cpl_data.valid) |
      (owner != OWNER_NONE) | tl_tx_d_valid | tl_tx_h_valid;

endmodule

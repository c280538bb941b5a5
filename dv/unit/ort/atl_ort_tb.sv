// Unit testbench top: the tag table and the response matcher with flat ports
module atl_ort_tb #(
    parameter int unsigned NUM_TAGS = 64,
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    parameter int unsigned DATA_W = atl_pkg::DATA_W,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned TOKEN_W = TAG_W + 1,
    localparam int unsigned DEST_W = $clog2(NUM_DEST),
    localparam int unsigned GEN_W = atl_pkg::GEN_W,
    localparam int unsigned EVT_W = $bits(atl_pkg::atl_evt_t)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              session_valid,
    input  logic [       atl_pkg::SESSION_W-1:0]              session,
    // allocation
    output logic                                              free_valid,
    output logic [                    TAG_W-1:0]              free_tag,
    output logic [                    GEN_W-1:0]              free_gen,
    output logic                                              all_quarantined,
    input  logic                                              alloc_valid,
    input  logic [                    TAG_W-1:0]              alloc_tag,
    input  logic [                    GEN_W-1:0]              alloc_gen,
    input  logic [        atl_pkg::AXI_ID_W-1:0]              alloc_id,
    input  logic                                              alloc_write,
    input  logic [           atl_pkg::LEN_W-1:0]              alloc_len,
    input  logic [                   DEST_W-1:0]              alloc_dest,
    input  logic [         atl_pkg::CLASS_W-1:0]              alloc_tclass,
    input  logic [                          2:0]              alloc_prot,
    input  logic [                         63:0]              alloc_addr,
    // request queue head
    input  logic                                              tx_req_valid,
    input  logic                                              tx_req_send,
    input  logic                                              tx_req_abort,
    input  logic [                    TAG_W-1:0]              tx_req_tag,
    output logic                                              tx_grant,
    output logic                                              tx_discard,
    // abort lanes
    input  logic [                          1:0]              lane_valid,
    input  logic [                          1:0][  TAG_W-1:0] lane_tag,
    input  logic [                          1:0][        1:0] lane_kind,
    input  logic [                          1:0]              lane_write,
    input  logic [                          1:0][ DEST_W-1:0] lane_dest,
    output logic [                          1:0]              lane_accepted,
    // return done
    input  logic                                              ret_valid,
    input  logic [                    TAG_W-1:0]              ret_tag,
    // completions: lane 0, lane 1, head abort, matcher
    output logic [                          3:0]              cpl_valid,
    output logic [                          3:0][TOKEN_W-1:0] cpl_token,
    output logic [                          3:0][        3:0] cpl_code,
    output logic [                          3:0]              cpl_priority,
    // strikes
    output logic [                          1:0]              strike_valid,
    output logic [                          1:0][ DEST_W-1:0] strike_dest,
    output logic                                              clear_valid,
    output logic [                   DEST_W-1:0]              clear_dest,
    // error log
    output logic                                              log_valid,
    output logic [$bits(atl_pkg::atl_log_t)-1:0]              log_rec,
    output logic [                          1:0]              log_lost,
    output logic [                      TAG_W:0]              tags_free,
    output logic [                      TAG_W:0]              tags_quarantined,
    // tag state
    output logic [                 NUM_TAGS-1:0]              live,
    output logic [                 NUM_TAGS-1:0]              quarantined,
    output logic                                              any_live,
    output logic                                              any_quarantined,
    output logic                                              any_busy,
    // receive stream
    input  logic                                              rx_valid,
    output logic                                              rx_ready,
    input  logic                                              rx_sop,
    input  logic                                              rx_eop,
    input  logic [           atl_pkg::LEN_W-1:0]              rx_beats_m1,
    input  logic [           atl_pkg::HDR_W-1:0]              rx_hdr,
    input  logic [                   DATA_W-1:0]              rx_data,
    output logic                                              rsp_evt_valid,
    output logic [                          2:0]              rsp_verdict,
    // reorder buffer data and drain answers
    output logic                                              rob_valid,
    output logic [                    TAG_W-1:0]              rob_tag,
    output logic [           atl_pkg::LEN_W-1:0]              rob_beat,
    output logic [                   DATA_W-1:0]              rob_data,
    output logic                                              answer_valid,
    output logic [          atl_pkg::NODE_W-1:0]              answer_src,
    output logic [        atl_pkg::MARKER_W-1:0]              answer_num,
    output logic [       atl_pkg::SESSION_W-1:0]              answer_session,
    output logic [                    EVT_W-1:0]              evt_ort,
    output logic [                    EVT_W-1:0]              evt_match
);

  atl_pkg::atl_cfg_t cfg;
  atl_pkg::atl_evt_t evt_ort_s;
  atl_pkg::atl_evt_t evt_match_s;

  always_comb begin
    cfg               = '0;
    cfg.session_valid = session_valid;
    cfg.session       = session;
  end

  atl_alloc_if #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST)
  ) alloc_bus ();
  atl_tx_if #(.NUM_TAGS(NUM_TAGS)) tx_bus ();
  atl_rsp_if #(.NUM_TAGS(NUM_TAGS)) rsp_bus ();
  atl_abort_if #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST)
  ) abort_read_bus ();
  atl_abort_if #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST)
  ) abort_write_bus ();
  atl_ret_if #(.NUM_TAGS(NUM_TAGS)) ret_bus ();
  atl_cpl_if #(.NUM_TAGS(NUM_TAGS)) cpl_read_bus ();
  atl_cpl_if #(.NUM_TAGS(NUM_TAGS)) cpl_write_bus ();
  atl_cpl_if #(.NUM_TAGS(NUM_TAGS)) cpl_head_bus ();
  atl_cpl_if #(.NUM_TAGS(NUM_TAGS)) cpl_match_bus ();
  atl_strike_if #(.NUM_DEST(NUM_DEST)) strike_bus ();
  atl_log_if log_bus ();
  atl_tagstate_if #(.NUM_TAGS(NUM_TAGS)) tagstate_bus ();
  atl_msg_if #(.DATA_W(DATA_W)) rx_bus ();
  atl_rob_data_if #(
      .NUM_TAGS(NUM_TAGS),
      .DATA_W  (DATA_W)
  ) rob_bus ();
  atl_drain_if #(.NUM_DEST(NUM_DEST)) drain_bus ();

  // Inputs
  assign alloc_bus.valid = alloc_valid;
  assign alloc_bus.tag = alloc_tag;
  assign alloc_bus.gen = alloc_gen;
  assign alloc_bus.id = alloc_id;
  assign alloc_bus.write = alloc_write;
  assign alloc_bus.len = alloc_len;
  assign alloc_bus.dest = alloc_dest;
  assign alloc_bus.tclass = alloc_tclass;
  assign alloc_bus.prot = alloc_prot;
  assign alloc_bus.addr = alloc_addr;

  assign tx_bus.req_valid = tx_req_valid;
  assign tx_bus.req_send = tx_req_send;
  assign tx_bus.req_abort = tx_req_abort;
  assign tx_bus.req_tag = tx_req_tag;

  assign abort_read_bus.valid = lane_valid[0];
  assign abort_read_bus.tag = lane_tag[0];
  assign abort_read_bus.kind = atl_pkg::abort_kind_e'(lane_kind[0]);
  assign abort_read_bus.write = lane_write[0];
  assign abort_read_bus.len = '0;
  assign abort_read_bus.dest = lane_dest[0];
  assign abort_write_bus.valid = lane_valid[1];
  assign abort_write_bus.tag = lane_tag[1];
  assign abort_write_bus.kind = atl_pkg::abort_kind_e'(lane_kind[1]);
  assign abort_write_bus.write = lane_write[1];
  assign abort_write_bus.len = '0;
  assign abort_write_bus.dest = lane_dest[1];

  assign ret_bus.valid = ret_valid;
  assign ret_bus.tag = ret_tag;

  assign rx_bus.valid = rx_valid;
  assign rx_bus.sop = rx_sop;
  assign rx_bus.eop = rx_eop;
  assign rx_bus.vc = 1'b1;
  assign rx_bus.beats_m1 = rx_beats_m1;
  assign rx_bus.hdr = atl_pkg::atl_hdr_t'(rx_hdr);
  assign rx_bus.data = rx_data;
  assign rx_bus.be = '1;

  // Outputs
  assign free_valid = alloc_bus.free_valid;
  assign free_tag = alloc_bus.free_tag;
  assign free_gen = alloc_bus.free_gen;
  assign all_quarantined = alloc_bus.all_quarantined;
  assign tx_grant = tx_bus.grant;
  assign tx_discard = tx_bus.discard;
  assign lane_accepted = {abort_write_bus.accepted, abort_read_bus.accepted};

  assign cpl_valid = {
    cpl_match_bus.valid, cpl_head_bus.valid, cpl_write_bus.valid, cpl_read_bus.valid
  };
  assign cpl_token = {
    cpl_match_bus.token, cpl_head_bus.token, cpl_write_bus.token, cpl_read_bus.token
  };
  assign cpl_code = {cpl_match_bus.code, cpl_head_bus.code, cpl_write_bus.code, cpl_read_bus.code};
  assign cpl_priority = {
    cpl_match_bus.priority_return,
    cpl_head_bus.priority_return,
    cpl_write_bus.priority_return,
    cpl_read_bus.priority_return
  };

  assign strike_valid = strike_bus.strike_valid;
  assign strike_dest = strike_bus.strike_dest;
  assign clear_valid = strike_bus.clear_valid;
  assign clear_dest = strike_bus.clear_dest;

  assign log_valid = log_bus.valid;
  assign log_rec = log_bus.rec;

  assign live = tagstate_bus.live;
  assign quarantined = tagstate_bus.quarantined;
  assign any_live = tagstate_bus.any_live;
  assign any_quarantined = tagstate_bus.any_quarantined;
  assign any_busy = tagstate_bus.any_busy;

  assign rx_ready = rx_bus.ready;
  assign rsp_evt_valid = rsp_bus.evt_valid;
  assign rsp_verdict = rsp_bus.verdict;

  assign rob_valid = rob_bus.valid;
  assign rob_tag = rob_bus.tag;
  assign rob_beat = rob_bus.beat;
  assign rob_data = rob_bus.data;

  assign answer_valid = drain_bus.answer_valid;
  assign answer_src = drain_bus.answer_src;
  assign answer_num = drain_bus.answer_num;
  assign answer_session = drain_bus.answer_session;

  assign evt_ort = evt_ort_s;
  assign evt_match = evt_match_s;

  atl_ort #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST)
  ) u_ort (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .alloc           (alloc_bus),
      .tx              (tx_bus),
      .rsp             (rsp_bus),
      .abort_read      (abort_read_bus),
      .abort_write     (abort_write_bus),
      .ret             (ret_bus),
      .cpl_read        (cpl_read_bus),
      .cpl_write       (cpl_write_bus),
      .cpl_head        (cpl_head_bus),
      .strike          (strike_bus),
      .log             (log_bus),
      .tagstate        (tagstate_bus),
      .evt             (evt_ort_s),
      .log_lost        (log_lost),
      .tags_free       (tags_free),
      .tags_quarantined(tags_quarantined)
  );

  atl_rsp_match #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST),
      .DATA_W  (DATA_W)
  ) u_match (
      .clk     (clk),
      .rst_n   (rst_n),
      .rx      (rx_bus),
      .rsp     (rsp_bus),
      .rob_data(rob_bus),
      .cpl     (cpl_match_bus),
      .strike  (strike_bus),
      .drain   (drain_bus),
      .evt     (evt_match_s)
  );

endmodule

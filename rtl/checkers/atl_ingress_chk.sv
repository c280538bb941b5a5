// Assertions on the request ingress
module atl_ingress_chk #(
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned DATA_W = atl_pkg::DATA_W,
    parameter int unsigned WBUF_BEATS = 32,
    parameter int unsigned STAGE_DEPTH = 8,
    localparam int unsigned STAGE_CNT_W = $clog2(STAGE_DEPTH + 1),
    localparam int unsigned REQ_W = ID_W + atl_pkg::AXI_ADDR_W + 8 + 3 + 2 + 1 + 4 + 3,
    localparam int unsigned W_W = DATA_W + DATA_W / 8 + 1,
    localparam int unsigned SLOT_W = $clog2(WBUF_BEATS)
) (
    input logic clk,
    input logic rst_n,
    input logic port_en,

    // AXI request channels
    input logic             arvalid,
    input logic             arready,
    input logic [REQ_W-1:0] ar_payload,
    input logic             awvalid,
    input logic             awready,
    input logic [REQ_W-1:0] aw_payload,
    input logic             wvalid,
    input logic             wready,
    input logic [  W_W-1:0] w_payload,
    input logic             wlast,

    // Room behind the readies
    input logic                   ar_queue_ready,
    input logic [STAGE_CNT_W-1:0] stage_count,

    // W beats against their AW
    input logic       aw_take,
    input logic       w_open,
    input logic       w_at_tail,
    input logic       w_take,
    input logic [7:0] w_beat,
    input logic [7:0] w_len,

    // Sends and grants
    input logic               hdr_valid,
    input atl_pkg::msg_type_e hdr_mtype,
    input logic               data_valid,
    input logic               data_sop,
    input logic               head_link,
    input logic               req_valid,
    input logic               req_send,
    input logic               req_abort,
    input logic               grant,
    input logic               discard,

    // Allocation and low power
    input logic lp_block,
    input logic alloc_valid,
    input logic append_valid,

    // Request queue and write data buffer
    input logic                  queue_push,
    input logic                  queue_in_ready,
    input logic                  buf_write,
    input logic [    SLOT_W-1:0] buf_slot,
    input logic [WBUF_BEATS-1:0] slot_free,
    input logic [WBUF_BEATS-1:0] slot_release
);

  import atl_pkg::*;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !port_en);

  // Readies are flops loaded with port_en, and show room that is already there
  a_ready_low_after_port_off :
  assert property (disable iff (1'b0) !port_en |=> !arready && !awready && !wready);
  a_ar_room :
  assert property (arready |-> ar_queue_ready);
  a_aw_room :
  assert property (awready |-> (stage_count < STAGE_CNT_W'(STAGE_DEPTH)));

  // AXI handshakes
  a_ar_stable :
  assert property (arvalid && !arready |=> arvalid && $stable(ar_payload));
  a_aw_stable :
  assert property (awvalid && !awready |=> awvalid && $stable(aw_payload));
  a_w_stable :
  assert property (wvalid && !wready |=> wvalid && $stable(w_payload));

  a_w_count :
  assert property (w_take |-> (wlast == (w_beat == w_len)));
  a_w_after_aw :
  assert property (w_take |-> w_open || aw_take);
  a_w_first_with_aw :
  assert property (w_take && !w_open |-> (w_beat == '0));
  a_w_slot_list_at_tail :
  assert property (!w_open |-> w_at_tail);

  // Link requests leave only on grant, and every link head is shown to the table
  a_hdr_granted :
  assert property (hdr_valid && (hdr_mtype != MSG_DRAIN_MARKER) |->
      req_valid && req_send && !req_abort && grant);
  a_data_granted :
  assert property (data_valid && data_sop |-> req_valid && req_send && !req_abort && grant);
  a_abort_not_granted :
  assert property (req_valid && req_abort |-> !grant);
  a_grant_needs_send :
  assert property (grant |-> req_valid && req_send);
  a_head_presented :
  assert property (head_link |-> req_valid);
  a_head_answer_single :
  assert property (!(grant && discard));

  // Low power
  a_no_alloc_in_lp :
  assert property (lp_block |-> !alloc_valid && !append_valid);
  a_no_send_in_lp :
  assert property (lp_block |-> !req_send && !hdr_valid && !(data_valid && data_sop));

  // Storage
  a_queue_no_overflow :
  assert property (queue_push |-> queue_in_ready);
  a_buffer_no_overflow :
  assert property (buf_write |-> slot_free[buf_slot]);
  a_slot_single_release :
  assert property ((slot_release & slot_free) == '0);

  // Cover points
  c_reads_back_to_back :
  cover property (hdr_valid && (hdr_mtype == MSG_RD_REQ) ##1
      hdr_valid && (hdr_mtype == MSG_RD_REQ));
  c_write_beats_back_to_back :
  cover property (data_valid && data_sop ##1 data_valid && !data_sop);
  c_head_abort :
  cover property (req_valid && req_abort);
  c_discard_without_send :
  cover property (req_valid && !req_send && !req_abort && discard);
  c_buffer_full :
  cover property (slot_free == '0);
  c_w_with_aw :
  cover property (w_take && !w_open);
  c_w_with_aw_burst :
  cover property (w_take && !w_open && (w_len != '0));

endmodule

bind atl_ingress atl_ingress_chk #(
    .ID_W       (ID_W),
    .DATA_W     (DATA_W),
    .WBUF_BEATS (WBUF_BEATS),
    .STAGE_DEPTH(STAGE_DEPTH)
) u_ingress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_en(port_en),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .ar_payload({
      axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst, axi.arlock, axi.arcache, axi.arprot
    }),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .aw_payload({
      axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst, axi.awlock, axi.awcache, axi.awprot
    }),
    .wvalid(axi.wvalid),
    .wready(axi.wready),
    .w_payload({axi.wdata, axi.wstrb, axi.wlast}),
    .wlast(axi.wlast),
    .ar_queue_ready(u_pipe.u_ar_queue.in_ready),
    .stage_count(u_wbuf.stage_count),
    .aw_take(u_wbuf.aw_push),
    .w_open(u_wbuf.w_open),
    .w_at_tail(u_wbuf.data_ptr == u_wbuf.tail_ptr),
    .w_take(u_wbuf.w_take),
    .w_beat(u_wbuf.w_beat),
    .w_len(u_wbuf.w_len),
    .hdr_valid(tx_hdr.valid),
    .hdr_mtype(tx_hdr.hdr.mtype),
    .data_valid(tx_data.valid),
    .data_sop(tx_data.sop),
    .head_link(u_tx.head_link),
    .req_valid(tx.req_valid),
    .req_send(tx.req_send),
    .req_abort(tx.req_abort),
    .grant(tx.grant),
    .discard(tx.discard),
    .lp_block(pwr.lp_block),
    .alloc_valid(alloc.valid),
    .append_valid(rob.append_valid),
    .queue_push(u_tx.queue_push),
    .queue_in_ready(u_tx.queue_in_ready),
    .buf_write(u_wbuf.w_store),
    .buf_slot(u_wbuf.free_slot),
    .slot_free(u_wbuf.slot_free),
    .slot_release(u_wbuf.slot_release)
);

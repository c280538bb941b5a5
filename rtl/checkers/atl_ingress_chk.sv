// Assertions on the request ingress
module atl_ingress_chk #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_SLOTS = atl_pkg::NUM_SLOTS,
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned DATA_W = atl_pkg::DATA_W,
    parameter int unsigned WBUF_BEATS = 32,
    parameter int unsigned STAGE_DEPTH = 8,
    localparam int unsigned STAGE_CNT_W = $clog2(STAGE_DEPTH + 1),
    localparam int unsigned REQ_W = ID_W + atl_pkg::AXI_ADDR_W + 8 + 3 + 2 + 1 + 4 + 3,
    localparam int unsigned W_W = DATA_W + DATA_W / 8 + 1,
    localparam int unsigned SLOT_W = $clog2(WBUF_BEATS),
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned TOKEN_W = TAG_W + 1,
    localparam int unsigned RSV_W = $clog2(NUM_SLOTS + 1),
    localparam int unsigned NUM_LOCAL = NUM_TAGS / 8,
    localparam int unsigned LOCAL_W = (NUM_LOCAL > 1) ? $clog2(NUM_LOCAL) : 1,
    localparam int unsigned DEST_W = $clog2(atl_pkg::NUM_DEST)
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

    // Stage 4 and its destination state
    input logic                               s4_load,
    input logic                               s4_valid,
    input logic                 [ DEST_W-1:0] s4_dest,
    input logic                 [ DEST_W-1:0] alloc_next_dest,
    input atl_pkg::dest_state_e               alloc_next_state,
    input logic                 [ DEST_W-1:0] alloc_dest,
    input atl_pkg::dest_state_e               alloc_state,
    input logic                               cpl_valid,
    input logic                 [TOKEN_W-1:0] cpl_token,
    input atl_pkg::err_code_e                 cpl_code,

    // Credits of the reorder buffer
    input logic [        RSV_W-1:0]              rsv_count,
    input logic                                   append_reserve,
    input logic [atl_pkg::LEN_W-1:0]              append_len,
    input logic                                   rsv_return,
    input logic [     NUM_LOCAL-1:0]              local_free,
    input logic [               1:0]              local_return_valid,
    input logic [               1:0][LOCAL_W-1:0] local_return_index,

    // Pre-head and head
    input logic                              head_load,
    input logic                              head_valid,
    input logic                 [DEST_W-1:0] head_dest,
    input logic                              head_failed,
    input logic                 [DEST_W-1:0] tx_next_dest,
    input atl_pkg::dest_state_e              tx_next_state,
    input logic                 [DEST_W-1:0] tx_dest,
    input atl_pkg::dest_state_e              tx_state,
    input logic                              pre_write,
    input logic                              head_write,
    input logic                              stream_active,
    input logic                              buf_read,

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

  // The disable condition is not sampled, so an attempt started at the last
  // reset edge can run on after the reset. Properties and cover points over
  // more than one cycle therefore repeat it, sampled, in their antecedent.
  default disable iff (!rst_n || !port_en);

  function automatic logic down(input dest_state_e state);
    return (state == DEST_FAILED) || (state == DEST_DRAINING);
  endfunction

  // Loads of stage 4 and of the head, seen one cycle later
  logic        s4_loaded_q;
  logic        head_loaded_q;
  dest_state_e s4_state;
  logic        head_down;
  int          rsv_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_loaded_q   <= 1'b0;
      head_loaded_q <= 1'b0;
    end else begin
      s4_loaded_q   <= s4_load;
      head_loaded_q <= head_load;
    end
  end

  assign s4_state = s4_loaded_q ? alloc_next_state : alloc_state;
  assign head_down = head_loaded_q ? (tx_next_state == DEST_FAILED) : (tx_state == DEST_FAILED);
  assign rsv_next  = int'(rsv_count) - (append_reserve ? int'(append_len) + 1 : 0) + int'(rsv_return);

  // Readies are flops loaded with port_en, and show room that is already there
  a_ready_low_after_port_off :
  assert property (disable iff (1'b0) !port_en |=> !arready && !awready && !wready);
  a_ar_room :
  assert property (arready |-> ar_queue_ready);
  a_aw_room :
  assert property (awready |-> (stage_count < STAGE_CNT_W'(STAGE_DEPTH)));

  // AXI handshakes
  a_ar_stable :
  assert property (rst_n && port_en && arvalid && !arready |=> arvalid && $stable(ar_payload));
  a_aw_stable :
  assert property (rst_n && port_en && awvalid && !awready |=> awvalid && $stable(aw_payload));
  a_w_stable :
  assert property (rst_n && port_en && wvalid && !wready |=> wvalid && $stable(w_payload));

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

  // Stage 4 is judged against its destination's state in that cycle. The
  // lookup answers are registered, so the answer in stage 4's first cycle is the
  // one that stage 3 asked for. The destinations are compared with === because
  // a request to an unwritten map entry carries an unknown one.
  a_alloc_next_dest :
  assert property (s4_loaded_q |-> alloc_dest === $past(alloc_next_dest));
  a_alloc_dest_held :
  assert property (s4_valid && !s4_loaded_q |-> alloc_dest === $past(alloc_dest));
  a_alloc_dest_is_s4 :
  assert property (s4_valid |-> alloc_dest === s4_dest);
  a_no_link_tag_when_down :
  assert property (alloc_valid |-> !down(s4_state));
  a_dest_failed_only_when_down :
  assert property (cpl_valid && (cpl_code == ERR_DEST_FAILED) |-> down(s4_state));

  // Local tokens and read slot reservations
  a_local_token_free :
  assert property (cpl_valid |->
      (cpl_token >= TOKEN_W'(NUM_TAGS)) && local_free[LOCAL_W'(cpl_token - TOKEN_W'(NUM_TAGS))]);
  a_local_return_held_read :
  assert property (local_return_valid[0] |-> !local_free[local_return_index[0]]);
  a_local_return_held_write :
  assert property (local_return_valid[1] |-> !local_free[local_return_index[1]]);
  a_local_returns_distinct :
  assert property (&local_return_valid |-> local_return_index[0] != local_return_index[1]);
  a_rsv_count_max :
  assert property (rsv_count <= RSV_W'(NUM_SLOTS));
  a_rsv_reserve_covered :
  assert property (append_reserve |-> rsv_count > RSV_W'(append_len));
  a_rsv_no_wrap :
  assert property ((rsv_next >= 0) && (rsv_next <= int'(NUM_SLOTS)));
  a_rsv_next :
  assert property (rst_n && port_en |=> int'(rsv_count) == $past(rsv_next));

  // The head is judged in every cycle against its destination's state then
  a_head_next_dest :
  assert property (head_loaded_q |-> tx_dest === $past(tx_next_dest));
  a_head_dest_held :
  assert property (head_valid && !head_loaded_q |-> tx_dest === $past(tx_dest));
  a_head_dest_is_head :
  assert property (head_valid |-> tx_dest === head_dest);
  a_head_failed_state :
  assert property (head_link |-> head_failed == head_down);
  a_failed_head_aborts :
  assert property (head_link |-> req_abort == head_down);
  a_failed_head_not_granted :
  assert property (head_link && head_failed |-> !grant);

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
  a_buffer_read_for_write :
  assert property (buf_read |-> pre_write || head_write || stream_active);

  // Cover points
  c_reads_back_to_back :
  cover property (rst_n && port_en && hdr_valid && (hdr_mtype == MSG_RD_REQ) ##1
      hdr_valid && (hdr_mtype == MSG_RD_REQ));
  c_write_beats_back_to_back :
  cover property (rst_n && port_en && data_valid && data_sop ##1 data_valid && !data_sop);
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
  c_s4_state_change_while_held :
  cover property (rst_n && port_en && s4_valid && !append_valid ##1
      s4_valid && !s4_loaded_q && (s4_state != $past(s4_state)));
  c_head_fails_on_arrival :
  cover property (head_loaded_q && head_link && head_down);
  c_rsv_return_at_zero :
  cover property ((rsv_count == '0) && rsv_return);
  c_two_local_returns_with_take :
  cover property (&local_return_valid && cpl_valid);

endmodule

bind atl_ingress atl_ingress_chk #(
    .NUM_TAGS   (NUM_TAGS),
    .NUM_SLOTS  (NUM_SLOTS),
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
    .s4_load(u_pipe.s3_adv),
    .s4_valid(u_pipe.s4_valid),
    .s4_dest(u_pipe.s4.dest),
    .alloc_next_dest(hl_alloc_next.dest),
    .alloc_next_state(hl_alloc_next.state),
    .alloc_dest(hl_alloc.dest),
    .alloc_state(hl_alloc.state),
    .cpl_valid(cpl.valid),
    .cpl_token(cpl.token),
    .cpl_code(cpl.code),
    .rsv_count(u_pipe.rsv_count_q),
    .append_reserve(rob.append_reserve),
    .append_len(rob.append_len),
    .rsv_return(rob.rsv_return),
    .local_free(u_pipe.local_free_q),
    .local_return_valid(rob.local_return_valid),
    .local_return_index(rob.local_return_index),
    .head_load(u_tx.head_load),
    .head_valid(u_tx.head_valid),
    .head_dest(u_tx.head.dest),
    .head_failed(u_tx.head_failed),
    .tx_next_dest(hl_tx_next.dest),
    .tx_next_state(hl_tx_next.state),
    .tx_dest(hl_tx.dest),
    .tx_state(hl_tx.state),
    .pre_write(u_tx.pre_valid && u_tx.pre.write),
    .head_write(u_tx.head_valid && u_tx.head.write),
    .stream_active(u_tx.stream_active),
    .buf_read(u_tx.rd_en),
    .queue_push(u_tx.queue_push),
    .queue_in_ready(u_tx.queue_in_ready),
    .buf_write(u_wbuf.w_store),
    .buf_slot(u_wbuf.free_slot),
    .slot_free(u_wbuf.slot_free),
    .slot_release(u_wbuf.slot_release)
);

// Request queue and TX stage of the ingress.
// Link requests and drain markers leave the in-order request queue through a
// pre-head register and the head register. A link request goes out only on the
// table's grant, reads and markers on the header lane and writes on the data lane,
// where a streamer sends the beats after the first so that the head is free for
// reads behind the write. An aborted head leaves on the table's discard without
// waiting for credit.
module atl_ingress_tx #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    parameter int unsigned DATA_W = atl_pkg::DATA_W,
    parameter int unsigned SLOT_W = 5,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned DEST_W = $clog2(NUM_DEST),
    localparam int unsigned STRB_W = DATA_W / 8,
    localparam int unsigned BUF_W = DATA_W + STRB_W,
    localparam int unsigned MAX_BEATS = atl_pkg::MAX_BEATS,
    localparam int unsigned LEN_W = atl_pkg::LEN_W,
    localparam int unsigned GEN_W = atl_pkg::GEN_W,
    localparam int unsigned CLASS_W = atl_pkg::CLASS_W
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          session_valid,
    input logic [atl_pkg::SESSION_W-1:0] session,
    input logic [   atl_pkg::NODE_W-1:0] src_node,
    input logic                          lp_block,

    // Link request from allocation
    input  logic                             push_valid,
    output logic                             push_ready,
    input  logic                             push_write,
    input  logic [    TAG_W-1:0]             push_tag,
    input  logic [    GEN_W-1:0]             push_gen,
    input  logic [   DEST_W-1:0]             push_dest,
    input  logic [  CLASS_W-1:0]             push_tclass,
    input  logic [    LEN_W-1:0]             push_len,
    input  logic [          2:0]             push_prot,
    input  logic [         63:0]             push_addr,
    input  logic [MAX_BEATS-1:0][SLOT_W-1:0] push_slots,

    atl_drain_if.ingress  drain,
    atl_tx_if.ingress     tx,
    atl_hlookup_if.client hl_tx_next,
    atl_hlookup_if.client hl_tx,
    atl_msg_if.source     tx_hdr,
    atl_msg_if.source     tx_data,

    // Write data buffer
    output logic              rd_en,
    output logic [SLOT_W-1:0] rd_slot,
    input  logic [ BUF_W-1:0] rd_data,

    // Slots released by a discarded write and by each sent beat
    output logic                             free_valid,
    output logic [MAX_BEATS-1:0][SLOT_W-1:0] free_slots,
    output logic [    LEN_W-1:0]             free_len,
    output logic                             beat_free_valid,
    output logic [   SLOT_W-1:0]             beat_free_slot,

    output logic busy
);

  import atl_pkg::*;

  localparam int unsigned QUEUE_DEPTH = NUM_TAGS + NUM_DRAINS;

  typedef logic [MAX_BEATS-1:0][SLOT_W-1:0] slots_t;

  typedef struct packed {
    logic                marker;
    logic                write;
    logic [TAG_W-1:0]    tag;
    logic [GEN_W-1:0]    gen;
    logic [DEST_W-1:0]   dest;
    logic [CLASS_W-1:0]  tclass;
    logic [LEN_W-1:0]    len;
    logic [2:0]          prot;
    logic [MARKER_W-1:0] marker_num;
    logic [63:0]         addr;
    slots_t              slots;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 3);

  // Request queue
  entry_t                 push_entry;
  entry_t                 out_entry;
  logic                   out_valid;
  logic                   out_ready;
  logic     [COUNT_W-1:0] queue_count;
  logic                   queue_push;
  logic                   queue_in_ready;

  // Pre-head and head
  logic                   pre_valid;
  entry_t                 pre;
  logic                   pre_stay;
  logic                   pre_load;
  logic                   head_valid;
  entry_t                 head;
  logic                   h_fresh;
  logic                   head_data_ready;
  logic                   head_link;
  logic                   head_failed;
  logic                   send_allowed;
  logic                   lane_ready;
  logic                   abort_req;
  logic                   sent;
  logic                   dropped;
  logic                   marker_sent;
  logic                   head_leave;
  logic                   head_stay;
  logic                   head_load;
  logic                   next_head_write;
  logic     [ SLOT_W-1:0] next_head_slot;
  atl_hdr_t               head_hdr;

  // Streamer for the beats after the first
  logic                   stream_active;
  logic     [  LEN_W-1:0] stream_beat;
  logic     [  LEN_W-1:0] stream_len;
  slots_t                 stream_slots;
  logic                   stream_start;
  logic                   stream_send;
  logic                   stream_last;
  logic                   stream_rd;
  logic                   stream_active_next;
  logic                   head_rd;

  // Queue push, drain markers first
  always_comb begin
    push_entry = '0;
    if (drain.marker_valid) begin
      push_entry.marker     = 1'b1;
      push_entry.dest       = drain.marker_dest;
      push_entry.marker_num = drain.marker_num;
    end else begin
      push_entry.write  = push_write;
      push_entry.tag    = push_tag;
      push_entry.gen    = push_gen;
      push_entry.dest   = push_dest;
      push_entry.tclass = push_tclass;
      push_entry.len    = push_len;
      push_entry.prot   = push_prot;
      push_entry.addr   = push_addr;
      push_entry.slots  = push_slots;
    end
  end

  assign drain.marker_ready = drain.marker_valid && queue_in_ready;
  assign push_ready = queue_in_ready && !drain.marker_valid;
  assign queue_push = drain.marker_ready || push_valid;

  atl_fifo_ram #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_in_ready),
      .in_data  (push_entry),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_entry),
      .count    (queue_count)
  );

  // Head decisions

  // Both health answers are flops that hold the destination's state of this
  // cycle. In its first cycle at the head a request takes the answer to the
  // destination that it showed from the pre-head, and from then on the other.
  assign head_link = head_valid && !head.marker;
  assign hl_tx_next.dest = pre.dest;
  assign hl_tx.dest = head.dest;
  assign head_failed = h_fresh ? (hl_tx_next.state == DEST_FAILED) : (hl_tx.state == DEST_FAILED);
  assign send_allowed = session_valid && !lp_block;
  assign lane_ready = head.write ? (tx_data.ready && !stream_active && head_data_ready) :
      tx_hdr.ready;
  assign abort_req = head_link && head_failed;

  // Every link head is shown to the table, because an ABORTED_UNSENT head must be
  // discarded while credit or the session is withheld. Only the grant waits for req_send.
  assign tx.req_valid = head_link;
  assign tx.req_send = lane_ready && send_allowed;
  assign tx.req_abort = abort_req;
  assign tx.req_tag = head.tag;

  assign sent = tx.grant;
  assign dropped = tx.discard;
  assign marker_sent = head_valid && head.marker && tx_hdr.ready && send_allowed;
  assign head_leave = sent || dropped || marker_sent;
  assign head_stay = head_valid && !head_leave;
  assign head_load = pre_valid && !head_stay;
  assign pre_stay = pre_valid && !head_load;
  assign pre_load = out_valid && !pre_stay;
  assign out_ready = pre_load;

  assign next_head_write = head_stay ? head.write : (pre_valid && pre.write);
  assign next_head_slot = head_stay ? head.slots[0] : pre.slots[0];

  // Pre-head and head registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_valid <= 1'b0;
    end else if (pre_load || head_load) begin
      pre_valid <= pre_load;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_leave || head_load) begin
      head_valid <= head_load;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h_fresh <= 1'b0;
    end else begin
      h_fresh <= head_load;
    end
  end

  always_ff @(posedge clk) begin
    if (pre_load) begin
      pre <= out_entry;
    end
    if (head_load) begin
      head <= pre;
    end
  end

  // Message header, session taken at send
  always_comb begin
    head_hdr         = '0;
    head_hdr.tag     = HDR_TAG_W'(head.tag);
    head_hdr.gen     = head.gen;
    head_hdr.session = session;
    head_hdr.src     = src_node;
    head_hdr.dst     = NODE_W'(head.dest);
    head_hdr.status  = RSP_OKAY;
    if (head.marker) begin
      head_hdr.mtype  = MSG_DRAIN_MARKER;
      head_hdr.marker = head.marker_num;
    end else begin
      head_hdr.mtype  = head.write ? MSG_WR_REQ : MSG_RD_REQ;
      head_hdr.tclass = head.tclass;
      head_hdr.len    = head.len;
      head_hdr.prot   = head.prot;
      head_hdr.addr   = head.addr;
    end
  end

  // Header lane
  assign tx_hdr.valid     = (sent && !head.write) || marker_sent;
  assign tx_hdr.sop       = 1'b1;
  assign tx_hdr.eop       = 1'b1;
  assign tx_hdr.vc        = 1'(VC_REQ);
  assign tx_hdr.beats_m1  = '0;
  assign tx_hdr.hdr       = head_hdr;
  assign tx_hdr.data      = '0;
  assign tx_hdr.be        = '0;

  // Data lane, first beat from the head and the rest from the streamer
  assign stream_start     = sent && head.write && (head.len != '0);
  assign stream_send      = stream_active && tx_data.ready;
  assign stream_last      = (stream_beat == stream_len);

  assign tx_data.valid    = (sent && head.write) || stream_active;
  assign tx_data.sop      = !stream_active;
  assign tx_data.eop      = stream_active ? stream_last : (head.len == '0);
  assign tx_data.vc       = 1'(VC_REQ);
  assign tx_data.beats_m1 = head.len;
  assign tx_data.hdr      = head_hdr;
  assign tx_data.data     = rd_data[DATA_W-1:0];
  assign tx_data.be       = rd_data[BUF_W-1:DATA_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_active <= 1'b0;
    end else if (stream_start || stream_send) begin
      stream_active <= stream_start || !stream_last;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_start) begin
      stream_beat  <= LEN_W'(1);
      stream_len   <= head.len;
      stream_slots <= head.slots;
    end else if (stream_send && !stream_last) begin
      stream_beat <= stream_beat + 1'b1;
    end
  end

  // Buffer reads. The RAM output holds the beat to be sent next, the
  // streamer's while it runs, otherwise the first beat of the next head write.
  assign stream_rd = stream_start || (stream_send && !stream_last);
  assign stream_active_next = stream_start || (stream_active && !(stream_send && stream_last));
  assign head_rd = next_head_write && !(head_stay && head_data_ready) && !stream_active_next;

  assign rd_en = stream_rd || head_rd;

  always_comb begin
    if (stream_start) begin
      rd_slot = head.slots[1];
    end else if (stream_rd) begin
      rd_slot = stream_slots[stream_beat+1'b1];
    end else begin
      rd_slot = next_head_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_data_ready <= 1'b0;
    end else begin
      head_data_ready <= head_rd || (head_stay && head_data_ready);
    end
  end

  // Slot release
  assign free_valid      = dropped && head.write;
  assign free_slots      = head.slots;
  assign free_len        = head.len;
  assign beat_free_valid = (sent && head.write) || stream_send;
  assign beat_free_slot  = stream_active ? stream_slots[stream_beat] : head.slots[0];

  assign busy            = (queue_count != '0) || pre_valid || head_valid || stream_active;

endmodule

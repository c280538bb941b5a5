// Formal harness of the completer at 4 slots, 2 sources and 4 tags per source
module atl_completer_formal #(
    parameter int unsigned NUM_SLOTS = 4,
    parameter int unsigned NUM_CHUNKS = 2,
    parameter int unsigned NUM_MARKERS = 2,
    parameter int unsigned DATA_W = 8,
    localparam int unsigned ID_W = 1,
    localparam int unsigned SLOT_W = $clog2(NUM_SLOTS),
    localparam int unsigned TAG_BITS = 2,
    localparam int unsigned KEY_W = ID_W + TAG_BITS,
    localparam int unsigned NUM_KEYS = 1 << KEY_W,
    localparam int unsigned NUM_SOURCES = 1 << ID_W,
    localparam int unsigned MARKER_W = atl_pkg::MARKER_W,
    localparam int unsigned LEN_W = atl_pkg::LEN_W
) (
    input logic                clk,
    input logic                rst_n,
    input logic                port_en,
    input logic                lp_block,
    // Inbound requests from VC 0
    input logic                inb_valid,
    input logic                inb_sop,
    input logic [         2:0] inb_mtype,
    input logic [    ID_W-1:0] inb_src,
    input logic [TAG_BITS-1:0] inb_tag,
    input logic [   LEN_W-1:0] inb_len,
    input logic [MARKER_W-1:0] inb_marker,
    // Local timeout of one slot
    input logic                timeout_fire,
    input logic [  SLOT_W-1:0] timeout_slot,
    // Responses to the link
    input logic                cpl_ready,
    // Local memory
    input logic                arready,
    input logic                awready,
    input logic                wready,
    input logic                rvalid,
    input logic [    ID_W-1:0] rid,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic                bvalid,
    input logic [    ID_W-1:0] bid,
    input logic [         1:0] bresp
);

  import atl_pkg::*;

  localparam int unsigned SEQ_W = $clog2(NUM_KEYS) + 1;

  // Unit under proof
  atl_cfg_t  cfg;
  atl_evt_t  evt;
  atl_hdr_t  in_hdr;
  atl_hdr_t  out_hdr;

  atl_tick_if tick ();
  atl_msg_if #(.DATA_W(DATA_W)) inb ();
  atl_msg_if #(.DATA_W(DATA_W)) cpl_data ();
  atl_axi_if #(
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) m_axi ();
  atl_pwr_if pwr ();

  atl_completer #(
      .NUM_SLOTS  (NUM_SLOTS),
      .NUM_CHUNKS (NUM_CHUNKS),
      .NUM_MARKERS(NUM_MARKERS),
      .ID_W       (ID_W),
      .DATA_W     (DATA_W)
  ) u_completer (
      .clk     (clk),
      .rst_n   (rst_n),
      .port_en (port_en),
      .cfg     (cfg),
      .src_node(NODE_W'(0)),
      .tick    (tick.client),
      .inb     (inb.sink),
      .cpl_data(cpl_data.source),
      .m_axi   (m_axi.master),
      .pwr     (pwr.completer),
      .evt     (evt)
  );

  // Inputs; address, class, session and generation stay at zero because no
  // property reads them
  always_comb begin
    cfg = '0;
    cfg.local_epoch_ticks = 16'({timeout_slot, timeout_fire});
    in_hdr = '0;
    in_hdr.mtype = msg_type_e'(inb_mtype);
    in_hdr.src = NODE_W'(inb_src);
    in_hdr.tag = 9'(inb_tag);
    in_hdr.len = inb_len;
    in_hdr.marker = inb_marker;
  end

  assign tick.tick = 1'b1;
  assign pwr.lp_block = lp_block;

  logic [LEN_W:0] w_left_q;
  logic           in_eop;

  assign in_eop = inb_sop ? (inb_mtype != 3'(MSG_WR_REQ) || inb_len == '0) : w_left_q == 1;

  assign inb.valid = inb_valid;
  assign inb.sop = inb_sop;
  assign inb.eop = in_eop;
  assign inb.vc = 1'b0;
  assign inb.beats_m1 = (inb_mtype == 3'(MSG_WR_REQ)) ? inb_len : '0;
  assign inb.hdr = in_hdr;
  assign inb.data = DATA_W'(inb_tag);
  assign inb.be = '1;

  assign cpl_data.ready = cpl_ready;
  assign out_hdr = cpl_data.hdr;

  assign m_axi.arready = arready;
  assign m_axi.awready = awready;
  assign m_axi.wready = wready;
  assign m_axi.rvalid = rvalid;
  assign m_axi.rid = rid;
  assign m_axi.rresp = rresp;
  assign m_axi.rlast = rlast;
  assign m_axi.rdata = '0;
  assign m_axi.bvalid = bvalid;
  assign m_axi.bid = bid;
  assign m_axi.bresp = bresp;

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // port_en and the unit reset as the registered reset makes them: port_en is
  // low whenever the unit is in reset, and the unit enters reset at most two
  // cycles after port_en falls
  logic [1:0] port_off_q = '0;
  logic [1:0] unit_reset_q = '0;

  always_ff @(posedge clk) begin
    port_off_q   <= {port_off_q[0], !port_en};
    unit_reset_q <= {unit_reset_q[0], !rst_n};
  end

  // Events at the ports
  logic              in_accept;
  logic              req_in;
  logic              marker_in;
  logic              rsp_out;
  logic              answer_out;
  logic [   KEY_W-1:0] in_key;
  logic [   KEY_W-1:0] out_key;
  logic              ar_go;
  logic              aw_go;
  logic              wlast_go;
  logic              r_go;
  logic              b_go;

  assign in_accept = inb_valid && inb.ready;
  assign req_in = in_accept && inb_sop && (inb_mtype == 3'(MSG_RD_REQ) ||
                                           inb_mtype == 3'(MSG_WR_REQ));
  assign marker_in = in_accept && inb_sop && inb_mtype == 3'(MSG_DRAIN_MARKER);
  assign rsp_out = cpl_data.valid && cpl_ready && cpl_data.sop &&
      (out_hdr.mtype == MSG_RD_RSP || out_hdr.mtype == MSG_WR_RSP);
  assign answer_out = cpl_data.valid && cpl_ready && cpl_data.sop &&
      out_hdr.mtype == MSG_DRAIN_ANSWER;
  assign in_key = {inb_src, inb_tag};
  assign out_key = {out_hdr.dst[ID_W-1:0], out_hdr.tag[TAG_BITS-1:0]};
  assign ar_go = m_axi.arvalid && arready;
  assign aw_go = m_axi.awvalid && awready;
  assign wlast_go = m_axi.wvalid && wready && m_axi.wlast;
  assign r_go = rvalid && m_axi.rready;
  assign b_go = bvalid && m_axi.bready;

  // Requests owed a response, keyed by source and tag, and open markers with the
  // requests each one waits for
  logic [NUM_KEYS-1:0]                                      owed_q;
  logic [NUM_KEYS-1:0]                                      key_write_q;
  logic [NUM_SOURCES-1:0][(1<<MARKER_W)-1:0]               open_q;
  logic [NUM_SOURCES-1:0][(1<<MARKER_W)-1:0][NUM_KEYS-1:0] waits_q;

  // Every request also has a record under the slot it was given, because a source can
  // reuse a tag after a timeout response while local memory still owes the old request
  //
  // taken: given the slot and not yet both answered on the link and by local memory
  // sent: picked by the response transmit
  // mem_done: its last R beat or its B was taken from local memory
  // w_done: its last W beat was taken by local memory
  logic                                alloc;
  logic [SLOT_W-1:0]                   alloc_slot;
  logic                                sent;
  logic [SLOT_W-1:0]                   sent_slot;
  logic [NUM_SLOTS-1:0]                taken_q;
  logic [NUM_SLOTS-1:0]                sent_q;
  logic [NUM_SLOTS-1:0]                mem_done_q;
  logic [NUM_SLOTS-1:0]                w_done_q;
  logic [NUM_SLOTS-1:0]                write_q;
  logic [NUM_SLOTS-1:0][KEY_W-1:0]     slot_key_q;
  logic [NUM_SLOTS-1:0][LEN_W-1:0]     len_q;
  logic [NUM_SLOTS-1:0][SEQ_W-1:0]     seq_q;
  logic [NUM_SLOTS-1:0][SEQ_W-1:0]     write_order_q;
  logic [NUM_SLOTS-1:0]                slot_done;
  logic [NUM_SLOTS-1:0]                slot_open;
  logic [NUM_SLOTS-1:0]                busy_q;

  assign alloc = u_completer.alloc;
  assign alloc_slot = u_completer.free_slot;
  assign sent = u_completer.sent_valid;
  assign sent_slot = u_completer.sent_slot;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_done
    assign slot_done[s] = sent_q[s] && mem_done_q[s];
    assign slot_open[s] = taken_q[s] && !slot_done[s];
  end

  // Local memory: requests issued and answered per ID and channel, read first
  logic [1:0][NUM_SOURCES-1:0][SEQ_W-1:0] in_seq_q;
  logic [1:0][NUM_SOURCES-1:0][SEQ_W-1:0] issued_q;
  logic [1:0][NUM_SOURCES-1:0][SEQ_W-1:0] answered_q;
  logic [NUM_SOURCES-1:0][LEN_W-1:0]      r_beat_q;
  logic [SEQ_W-1:0]                       write_in_q;
  logic [SEQ_W-1:0]                       write_data_q;

  // The request that local memory answers on each ID
  logic [SLOT_W-1:0] r_slot;
  logic [SLOT_W-1:0] b_slot;
  logic [SLOT_W-1:0] w_slot;
  logic              r_found;
  logic              b_found;

  always_comb begin
    r_slot = '0;
    b_slot = '0;
    w_slot = '0;
    r_found = 1'b0;
    b_found = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (taken_q[s] && !mem_done_q[s]) begin
        if (!write_q[s] && slot_key_q[s][KEY_W-1-:ID_W] == rid &&
            seq_q[s] == answered_q[0][rid]) begin
          r_slot = SLOT_W'(s);
          r_found = 1'b1;
        end
        if (write_q[s] && slot_key_q[s][KEY_W-1-:ID_W] == bid &&
            seq_q[s] == answered_q[1][bid]) begin
          b_slot = SLOT_W'(s);
          b_found = 1'b1;
        end
        if (write_q[s] && write_order_q[s] == write_data_q) begin
          w_slot = SLOT_W'(s);
        end
      end
    end
  end

  logic r_burst_end;

  assign r_burst_end = r_beat_q[rid] == len_q[r_slot];

  // Shadow update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q       <= '0;
      open_q       <= '0;
      taken_q      <= '0;
      in_seq_q     <= '0;
      issued_q     <= '0;
      answered_q   <= '0;
      r_beat_q     <= '0;
      write_in_q   <= '0;
      write_data_q <= '0;
      w_left_q     <= '0;
    end else begin
      if (in_accept) begin
        if (inb_sop && inb_mtype == 3'(MSG_WR_REQ)) begin
          w_left_q <= (LEN_W + 1)'(inb_len);
        end else if (!inb_sop) begin
          w_left_q <= w_left_q - 1'b1;
        end
      end
      if (rsp_out) begin
        owed_q[out_key] <= 1'b0;
        for (int s = 0; s < NUM_SOURCES; s++) begin
          for (int m = 0; m < (1 << MARKER_W); m++) begin
            waits_q[s][m][out_key] <= 1'b0;
          end
        end
      end
      if (req_in) begin
        owed_q[in_key] <= 1'b1;
        key_write_q[in_key] <= inb_mtype == 3'(MSG_WR_REQ);
        in_seq_q[inb_mtype[0]][inb_src] <= in_seq_q[inb_mtype[0]][inb_src] + 1'b1;
        if (inb_mtype == 3'(MSG_WR_REQ)) begin
          write_in_q <= write_in_q + 1'b1;
        end
      end
      if (marker_in) begin
        open_q[inb_src][inb_marker] <= 1'b1;
        for (int k = 0; k < NUM_KEYS; k++) begin
          waits_q[inb_src][inb_marker][k] <= owed_q[k] && k[KEY_W-1-:ID_W] == inb_src &&
              !(rsp_out && out_key == KEY_W'(k));
        end
      end
      if (answer_out) begin
        open_q[out_hdr.dst[ID_W-1:0]][out_hdr.marker] <= 1'b0;
      end
      if (ar_go) begin
        issued_q[0][m_axi.arid] <= issued_q[0][m_axi.arid] + 1'b1;
      end
      if (aw_go) begin
        issued_q[1][m_axi.awid] <= issued_q[1][m_axi.awid] + 1'b1;
      end
      if (wlast_go) begin
        w_done_q[w_slot] <= 1'b1;
        write_data_q <= write_data_q + 1'b1;
      end
      if (r_go) begin
        r_beat_q[rid] <= r_burst_end ? '0 : r_beat_q[rid] + 1'b1;
        if (rlast) begin
          answered_q[0][rid] <= answered_q[0][rid] + 1'b1;
          mem_done_q[r_slot] <= 1'b1;
        end
      end
      if (b_go) begin
        answered_q[1][bid] <= answered_q[1][bid] + 1'b1;
        mem_done_q[b_slot] <= 1'b1;
      end
      taken_q <= taken_q & ~slot_done;
      if (sent) begin
        sent_q[sent_slot] <= 1'b1;
      end
      if (alloc) begin
        taken_q[alloc_slot] <= 1'b1;
        sent_q[alloc_slot] <= 1'b0;
        mem_done_q[alloc_slot] <= 1'b0;
        w_done_q[alloc_slot] <= 1'b0;
        write_q[alloc_slot] <= inb_mtype == 3'(MSG_WR_REQ);
        slot_key_q[alloc_slot] <= in_key;
        len_q[alloc_slot] <= inb_len;
        seq_q[alloc_slot] <= in_seq_q[inb_mtype[0]][inb_src];
        write_order_q[alloc_slot] <= write_in_q;
      end
    end
    busy_q <= rst_n ? u_completer.busy : '0;
  end

  // AXI payload held while valid waits for ready
  logic             r_stall_q;
  logic             b_stall_q;
  logic [ID_W+2:0]  r_payload_q;
  logic [ID_W+1:0]  b_payload_q;

  always_ff @(posedge clk) begin
    r_stall_q <= rst_n && rvalid && !m_axi.rready;
    b_stall_q <= rst_n && bvalid && !m_axi.bready;
    r_payload_q <= {rid, rresp, rlast};
    b_payload_q <= {bid, bresp};
  end

  // Interface rules of the neighbours
  //
  // The link delivers whole messages, and a header-only request or marker can sit
  // between the beats of a write. A source reuses a tag only after its response,
  // and opens a marker number again only after its answer. Local memory answers
  // each ID in order per channel, a read with len+1 beats, and a write after its
  // last data beat.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!port_en);
    end
    if (port_off_q[1]) begin
      assume (!rst_n || unit_reset_q != '0);
    end
    if (inb_valid) begin
      assume (!inb_sop || inb_mtype == 3'(MSG_RD_REQ) || inb_mtype == 3'(MSG_WR_REQ) ||
              inb_mtype == 3'(MSG_DRAIN_MARKER));
      if (w_left_q == '0) begin
        assume (inb_sop);
      end else if (inb_sop) begin
        assume (inb_mtype != 3'(MSG_WR_REQ));
      end
      if (inb_sop && inb_mtype != 3'(MSG_DRAIN_MARKER)) begin
        assume (!owed_q[in_key]);
      end
      if (inb_sop && inb_mtype == 3'(MSG_DRAIN_MARKER)) begin
        assume (!open_q[inb_src][inb_marker]);
      end
    end
    if (rvalid) begin
      assume (r_found && issued_q[0][rid] != answered_q[0][rid] && rlast == r_burst_end);
    end
    if (bvalid) begin
      assume (b_found && issued_q[1][bid] != answered_q[1][bid] && w_done_q[b_slot]);
    end
    if (r_stall_q) begin
      assume (rvalid && r_payload_q == {rid, rresp, rlast});
    end
    if (b_stall_q) begin
      assume (bvalid && b_payload_q == {bid, bresp});
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && started_q) begin
      // One response per request, and none without a memory answer unless it is a timeout
      if (rsp_out) begin
        a_rsp_owed : assert (owed_q[out_key] && out_hdr.dst == NODE_W'(out_key[KEY_W-1-:ID_W]) &&
                             (out_hdr.mtype == MSG_WR_RSP) == key_write_q[out_key]);
      end

      // Drain answers after every earlier response from the source
      if (answer_out) begin
        a_answer_after : assert (out_hdr.dst[NODE_W-1:ID_W] == '0 &&
                                 open_q[out_hdr.dst[ID_W-1:0]][out_hdr.marker] &&
                                 waits_q[out_hdr.dst[ID_W-1:0]][out_hdr.marker] == '0);
      end

      // Slots are taken free and freed exactly once, after the response and the memory answer
      if (sent) begin
        a_rsp_answered : assert (u_completer.u_tx.beat_status == RSP_TIMEOUT ||
                                 mem_done_q[sent_slot]);
      end
      a_slot_alloc : assert (!alloc || !slot_open[alloc_slot]);
      a_slot_sent : assert (!sent || (taken_q[sent_slot] && !sent_q[sent_slot]));
      a_slot_open : assert ((slot_open & ~u_completer.busy) == '0);
      a_slot_free : assert ((busy_q & ~u_completer.busy & ~slot_done) == '0);
    end
  end

endmodule

// Bound checker of atl_completer: AXI master handshakes, one response per
// request, and drain answers only after the responses they wait for
module atl_completer_chk #(
    parameter  int unsigned NUM_SLOTS = atl_pkg::NUM_CPL_SLOTS,
    localparam int unsigned SLOT_W    = $clog2(NUM_SLOTS)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 port_en,
    input logic                 lp_block,
    input logic                 inb_valid,
    input logic                 inb_ready,
    input logic                 inb_sop,
    input logic [        127:0] inb_hdr,
    input logic                 cpl_valid,
    input logic                 cpl_ready,
    input logic                 cpl_sop,
    input logic [        127:0] cpl_hdr,
    input logic                 arvalid,
    input logic                 arready,
    input logic [         85:0] ar_payload,
    input logic                 awvalid,
    input logic                 awready,
    input logic [         85:0] aw_payload,
    input logic                 wvalid,
    input logic                 wready,
    input logic [        576:0] w_payload,
    input logic                 rready,
    input logic                 bready,
    input logic                 rvalid,
    input logic [          7:0] rid,
    input logic                 rlast,
    input logic                 bvalid,
    input logic [          7:0] bid,
    input logic                 alloc,
    input logic [          7:0] alloc_slot,
    input logic                 sent_valid,
    input logic [          7:0] sent_slot,
    input logic [          1:0] sent_status,
    input logic [        255:0] busy,
    input logic [   SLOT_W-1:0] free_slot,
    input logic                 free_found
);

  import atl_pkg::*;

  localparam int unsigned KEY_W = NODE_W + 9;
  localparam int unsigned MAX_OPEN = 16;

  // Only the fields that identify requests and markers are checked
  /* verilator lint_off UNUSEDSIGNAL */
  atl_hdr_t in_hdr;
  atl_hdr_t out_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     req_in;
  logic     marker_in;
  logic     rsp_out;
  logic     answer_out;

  assign in_hdr = atl_hdr_t'(inb_hdr);
  assign out_hdr = atl_hdr_t'(cpl_hdr);
  assign req_in     = inb_valid && inb_ready && inb_sop &&
      ((in_hdr.mtype == MSG_RD_REQ) || (in_hdr.mtype == MSG_WR_REQ));
  assign marker_in = inb_valid && inb_ready && inb_sop && (in_hdr.mtype == MSG_DRAIN_MARKER);
  assign rsp_out    = cpl_valid && cpl_ready && cpl_sop &&
      ((out_hdr.mtype == MSG_RD_RSP) || (out_hdr.mtype == MSG_WR_RSP));
  assign answer_out = cpl_valid && cpl_ready && cpl_sop && (out_hdr.mtype == MSG_DRAIN_ANSWER);

  // Requests owed a response, keyed by source and tag
  bit                         owed            [ 1<<KEY_W];
  int unsigned                arrival         [ 1<<KEY_W];
  int unsigned                owed_count      [1<<NODE_W];
  int unsigned                sequence_number;

  // Open markers
  bit                         open_valid      [ MAX_OPEN];
  logic        [  NODE_W-1:0] open_src        [ MAX_OPEN];
  logic        [MARKER_W-1:0] open_marker     [ MAX_OPEN];
  int unsigned                open_arrival    [ MAX_OPEN];
  int unsigned                open_remaining  [ MAX_OPEN];

  logic        [   KEY_W-1:0] out_key;
  logic        [   KEY_W-1:0] in_key;

  assign out_key = {out_hdr.dst, out_hdr.tag};
  assign in_key  = {in_hdr.src, in_hdr.tag};

  always @(posedge clk) begin
    if (!rst_n || !port_en) begin
      for (int k = 0; k < (1 << KEY_W); k++) owed[k] <= 1'b0;
      sequence_number <= 0;
      for (int n = 0; n < (1 << NODE_W); n++) owed_count[n] <= 0;
      for (int m = 0; m < MAX_OPEN; m++) open_valid[m] <= 1'b0;
    end else begin : model
      int unsigned src_owed;
      bit found;
      src_owed = owed_count[in_hdr.src];
      found    = 1'b0;

      if (rsp_out) begin
        a_answered_once :
        assert (owed[out_key])
        else $error("response to src %0d tag %0d that is not owed", out_hdr.dst, out_hdr.tag);
        owed[out_key] <= 1'b0;
        owed_count[out_hdr.dst] <= owed_count[out_hdr.dst] - 1;
        if (out_hdr.dst == in_hdr.src) src_owed = src_owed - 1;
        for (int m = 0; m < MAX_OPEN; m++) begin
          if (open_valid[m] && (open_src[m] == out_hdr.dst) &&
              (arrival[out_key] < open_arrival[m])) begin
            open_remaining[m] <= open_remaining[m] - 1;
          end
        end
      end

      if (req_in) begin
        a_one_request_per_tag :
        assert (!owed[in_key] || (rsp_out && out_key == in_key))
        else $error("request from src %0d tag %0d while one is owed", in_hdr.src, in_hdr.tag);
        owed[in_key] <= 1'b1;
        arrival[in_key] <= sequence_number;
        owed_count[in_hdr.src] <= src_owed + 1;
      end

      if (marker_in) begin
        for (int m = 0; m < MAX_OPEN; m++) begin
          if (!open_valid[m] && !found) begin
            found = 1'b1;
            open_valid[m]     <= 1'b1;
            open_src[m]       <= in_hdr.src;
            open_marker[m]    <= in_hdr.marker;
            open_arrival[m]   <= sequence_number;
            open_remaining[m] <= src_owed;
          end
        end
      end

      if (answer_out) begin
        found = 1'b0;
        for (int m = 0; m < MAX_OPEN; m++) begin
          if (open_valid[m] && !found && (open_src[m] == out_hdr.dst) &&
              (open_marker[m] == out_hdr.marker)) begin
            found = 1'b1;
            a_answer_after_responses :
            assert (open_remaining[m] == 0)
            else
              $error(
                  "drain answer to %0d with %0d responses still owed",
                  out_hdr.dst,
                  open_remaining[m]
              );
            open_valid[m] <= 1'b0;
          end
        end
        a_answer_has_marker :
        assert (found)
        else $error("drain answer to %0d without a marker", out_hdr.dst);
      end

      if (req_in || marker_in) sequence_number <= sequence_number + 1;
    end
  end

  // Slot model
  //
  // Every request also has a record under the slot it was given, because a source
  // can reuse a tag after a timeout response while local memory still owes the old
  // request. Local memory answers each ID in order per channel, so the slot that an
  // R burst or a B belongs to is found from per-ID sequence numbers.
  localparam int unsigned SEQ_W = 9;

  logic [NUM_CPL_SLOTS-1:0] taken_q;
  logic [NUM_CPL_SLOTS-1:0] slot_sent_q;
  logic [NUM_CPL_SLOTS-1:0] mem_done_q;
  logic [NUM_CPL_SLOTS-1:0] slot_write_q;
  logic [          7:0]     slot_id_q    [NUM_CPL_SLOTS];
  logic [    SEQ_W-1:0]     slot_seq_q   [NUM_CPL_SLOTS];
  logic [    SEQ_W-1:0]     in_seq_q     [2][256];
  logic [    SEQ_W-1:0]     answered_q   [2][256];
  logic [NUM_CPL_SLOTS-1:0] busy_q;
  logic [NUM_CPL_SLOTS-1:0] slot_done;
  logic [NUM_CPL_SLOTS-1:0] slot_open;
  logic [          7:0]     r_slot;
  logic [          7:0]     b_slot;
  logic                     in_write_req;

  assign in_write_req = in_hdr.mtype == MSG_WR_REQ;
  assign slot_done = slot_sent_q & mem_done_q;
  assign slot_open = taken_q & ~slot_done;

  always_comb begin
    r_slot = '0;
    b_slot = '0;
    for (int s = 0; s < NUM_CPL_SLOTS; s++) begin
      if (taken_q[s] && !mem_done_q[s] && !slot_write_q[s] && slot_id_q[s] == rid &&
          slot_seq_q[s] == answered_q[0][rid]) begin
        r_slot = 8'(s);
      end
      if (taken_q[s] && !mem_done_q[s] && slot_write_q[s] && slot_id_q[s] == bid &&
          slot_seq_q[s] == answered_q[1][bid]) begin
        b_slot = 8'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !port_en) begin
      taken_q <= '0;
      for (int i = 0; i < 256; i++) begin
        in_seq_q[0][i] <= '0;
        in_seq_q[1][i] <= '0;
        answered_q[0][i] <= '0;
        answered_q[1][i] <= '0;
      end
    end else begin
      taken_q <= taken_q & ~slot_done;
      if (sent_valid) begin
        slot_sent_q[sent_slot] <= 1'b1;
      end
      if (rvalid && rready && rlast) begin
        mem_done_q[r_slot] <= 1'b1;
        answered_q[0][rid] <= answered_q[0][rid] + 1'b1;
      end
      if (bvalid && bready) begin
        mem_done_q[b_slot] <= 1'b1;
        answered_q[1][bid] <= answered_q[1][bid] + 1'b1;
      end
      if (alloc) begin
        taken_q[alloc_slot] <= 1'b1;
        slot_sent_q[alloc_slot] <= 1'b0;
        mem_done_q[alloc_slot] <= 1'b0;
        slot_write_q[alloc_slot] <= in_write_req;
        slot_id_q[alloc_slot] <= in_hdr.src[7:0];
        slot_seq_q[alloc_slot] <= in_seq_q[in_write_req][in_hdr.src[7:0]];
        in_seq_q[in_write_req][in_hdr.src[7:0]] <= in_seq_q[in_write_req][in_hdr.src[7:0]] + 1'b1;
      end
    end
    busy_q <= (rst_n && port_en) ? busy : '0;
  end

  // Responses and drain answers, the same rules as the model above in concurrent form
  //
  // The models are cleared from the first edge of port_en low, while the unit
  // runs on its old state until its own reset. The disable condition is not
  // sampled, so at the last reset edge, where the unit's reset copy and port_en
  // rise, the checks below would compare that old state with the cleared
  // models. Each one therefore also takes the sampled rst_n and port_en.
  logic live;
  logic rsp_owed;
  logic answer_ready;

  assign live = rst_n && port_en;

  always_comb begin
    rsp_owed = owed[out_key];
    answer_ready = 1'b0;
    for (int m = 0; m < MAX_OPEN; m++) begin
      if (open_valid[m] && open_src[m] == out_hdr.dst && open_marker[m] == out_hdr.marker &&
          open_remaining[m] == 0) begin
        answer_ready = 1'b1;
      end
    end
  end

  a_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) live && rsp_out |-> rsp_owed);

  a_answer_after :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      live && answer_out |-> answer_ready);

  // Slots are taken free and freed exactly once, after the response and the memory answer
  a_rsp_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      live && sent_valid |-> sent_status == RSP_TIMEOUT || mem_done_q[sent_slot]);

  a_slot_alloc :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      live && alloc |-> !slot_open[alloc_slot]);

  a_slot_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      live && sent_valid |-> taken_q[sent_slot] && !slot_sent_q[sent_slot]);

  a_slot_open :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      live |-> (slot_open & ~busy) == '0);

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      live |-> (busy_q & ~busy & ~slot_done) == '0);

  // AXI master handshakes. Only a reset may drop a valid that was not taken.
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      arvalid && !arready && port_en |=> arvalid && $stable(
      ar_payload
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      awvalid && !awready && port_en |=> awvalid && $stable(
      aw_payload
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      wvalid && !wready && port_en |=> wvalid && $stable(
      w_payload
  ));
  a_idle_after_port_reset :
  assert property (@(posedge clk)
      !port_en |=> !arvalid && !awvalid && !wvalid && !rready && !bready);
  a_no_request_taken_in_reset :
  assert property (@(posedge clk) !rst_n |-> !inb_ready);
  a_no_start_while_blocked :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      lp_block |-> !(req_in || marker_in));

  // The slot held for the next allocation is idle
  a_free_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) free_found |-> !busy[free_slot]);

endmodule

bind atl_completer atl_completer_chk #(
    .NUM_SLOTS(NUM_SLOTS)
) u_completer_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .port_en   (port_en),
    .lp_block  (pwr.lp_block),
    .inb_valid (inb.valid),
    .inb_ready (inb.ready),
    .inb_sop   (inb.sop),
    .inb_hdr   (inb.hdr),
    .cpl_valid (cpl_data.valid),
    .cpl_ready (cpl_data.ready),
    .cpl_sop   (cpl_data.sop),
    .cpl_hdr   (cpl_data.hdr),
    .arvalid   (m_axi.arvalid),
    .arready   (m_axi.arready),
    .ar_payload({m_axi.arid, m_axi.araddr, m_axi.arlen, m_axi.arprot, m_axi.arsize}),
    .awvalid   (m_axi.awvalid),
    .awready   (m_axi.awready),
    .aw_payload({m_axi.awid, m_axi.awaddr, m_axi.awlen, m_axi.awprot, m_axi.awsize}),
    .wvalid    (m_axi.wvalid),
    .wready    (m_axi.wready),
    .w_payload ({m_axi.wdata, m_axi.wstrb, m_axi.wlast}),
    .rready    (m_axi.rready),
    .bready    (m_axi.bready),
    .rvalid    (m_axi.rvalid),
    .rid       (8'(m_axi.rid)),
    .rlast     (m_axi.rlast),
    .bvalid    (m_axi.bvalid),
    .bid       (8'(m_axi.bid)),
    .alloc     (alloc),
    .alloc_slot(8'(free_slot)),
    .sent_valid(sent_valid),
    .sent_slot (8'(sent_slot)),
    .sent_status(u_tx.beat_status),
    .busy      (256'(busy)),
    .free_slot (free_slot),
    .free_found(free_found)
);

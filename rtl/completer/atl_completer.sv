// Completer of the bridge build: serves inbound requests from local memory.
// Each request takes a slot, goes out on the AXI4 master, and joins its ID's
// read or write list until local memory answers. R and B pass through register
// slices first, so the list lookups start from flops. Read bursts are gathered
// in data chunks and sent as one response message, and a local timeout answers
// a slot with an error and drops its late response.
module atl_completer #(
    parameter  int unsigned NUM_SLOTS   = atl_pkg::NUM_CPL_SLOTS,
    parameter  int unsigned NUM_CHUNKS  = 16,
    parameter  int unsigned NUM_MARKERS = 4,
    parameter  int unsigned ID_W        = atl_pkg::AXI_ID_W,
    parameter  int unsigned DATA_W      = atl_pkg::DATA_W,
    localparam int unsigned STRB_W      = DATA_W / 8,
    localparam int unsigned SLOT_W      = $clog2(NUM_SLOTS),
    localparam int unsigned CHUNK_W     = $clog2(NUM_CHUNKS)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      port_en,
    // Only the local base and epoch length are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  atl_pkg::atl_cfg_t                         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                [atl_pkg::NODE_W-1:0] src_node,
           atl_tick_if.client                         tick,
           atl_msg_if.sink                            inb,
           atl_msg_if.source                          cpl_data,
           atl_axi_if.master                          m_axi,
           atl_pwr_if.completer                       pwr,
    output atl_pkg::atl_evt_t                         evt
);

  import atl_pkg::*;

  localparam logic [2:0] AXI_SIZE_64B = 3'd6;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef struct packed {
    logic [ID_W-1:0]       id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [LEN_W-1:0]      len;
    logic [2:0]            prot;
  } addr_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } wbeat_t;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [CHUNK_W-1:0] chunk;
    rsp_status_e        status;
    logic [LEN_W-1:0]   beats_m1;
  } rd_done_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    rsp_status_e       status;
  } wr_done_t;

  typedef struct packed {
    logic                 write;
    logic [NODE_W-1:0]    src;
    logic [LEN_W-1:0]     len;
    logic [CLASS_W-1:0]   tclass;
    logic [SESSION_W-1:0] session;
    logic [GEN_W-1:0]     gen;
    logic [8:0]           tag;
  } ctx_t;

  // Local address by a parallel-prefix (Kogge-Stone) add. Synthesis maps a plain
  // add, and also the earlier split at bit 32, to one ripple chain, and 64 bits of
  // ripple from the inbound header miss the clock.
  function automatic logic [AXI_ADDR_W-1:0] local_address(input logic [AXI_ADDR_W-1:0] base,
                                                          input logic [63:0] offset);
    logic [AXI_ADDR_W-1:0] half_sum;
    logic [AXI_ADDR_W-1:0] carry_generate;
    logic [AXI_ADDR_W-1:0] carry_propagate;
    half_sum = base ^ offset;
    carry_generate = base & offset;
    carry_propagate = half_sum;

    // Each level doubles the span, top bit first so a level reads only the one before
    for (int span = 1; span < AXI_ADDR_W; span = span * 2) begin
      for (int bit_index = AXI_ADDR_W - 1; bit_index >= span; bit_index--) begin
        carry_generate[bit_index] = carry_generate[bit_index] |
            (carry_propagate[bit_index] & carry_generate[bit_index-span]);
        carry_propagate[bit_index] = carry_propagate[bit_index] & carry_propagate[bit_index-span];
      end
    end

    return half_sum ^ {carry_generate[AXI_ADDR_W-2:0], 1'b0};
  endfunction

  function automatic rsp_status_e status_of(logic [1:0] resp);
    rsp_status_e status;
    unique case (resp)
      AXI_SLVERR: status = RSP_SLVERR;
      AXI_DECERR: status = RSP_DECERR;
      default:    status = RSP_OKAY;
    endcase
    return status;
  endfunction

  // Slot state
  logic        [NUM_SLOTS-1:0] busy;
  logic        [NUM_SLOTS-1:0] waiting;
  logic        [NUM_SLOTS-1:0] unanswered;
  logic        [   SLOT_W-1:0] free_slot;
  logic                        free_found;
  logic                        rd_timed_out;
  logic                        rd_has_chunk;
  logic        [  CHUNK_W-1:0] rd_chunk;
  logic        [    LEN_W-1:0] rd_beat;
  rsp_status_e                 rd_status;
  logic                        wr_timed_out;

  // Inbound requests
  logic                        ar_room;
  logic                        aw_room;
  logic                        w_room;
  logic                        marker_room;
  logic                        in_write;
  logic                        in_ready;
  logic                        in_accept;
  logic                        in_start;
  logic                        in_read;
  logic                        in_wrreq;
  logic                        in_marker;
  logic                        alloc;
  logic                        w_push;
  msg_type_e                   in_type;

  assign in_type = inb.hdr.mtype;

  always_comb begin
    in_ready = 1'b1;
    if (inb.sop) begin
      unique case (in_type)
        MSG_RD_REQ:       in_ready = !pwr.lp_block && free_found && ar_room;
        MSG_WR_REQ:       in_ready = !pwr.lp_block && free_found && aw_room && w_room;
        MSG_DRAIN_MARKER: in_ready = !pwr.lp_block && marker_room;
        default:          in_ready = 1'b1;
      endcase
    end else if (in_write) begin
      in_ready = w_room;
    end
  end

  // Reset gates only the ready that leaves the unit. It arrives late, so it is
  // kept off the allocation path, and whatever an accept in reset could write
  // is either reset or unused until the next allocation.
  assign inb.ready = rst_n & in_ready;
  assign in_accept = inb.valid & in_ready;
  assign in_start  = in_accept & inb.sop;
  assign in_read   = in_start && (in_type == MSG_RD_REQ);
  assign in_wrreq  = in_start && (in_type == MSG_WR_REQ);
  assign in_marker = in_start && (in_type == MSG_DRAIN_MARKER);
  assign alloc     = in_read | in_wrreq;
  assign w_push    = in_wrreq | (in_accept & ~inb.sop & in_write);

  // A header-only request can sit between the beats of a write, because the
  // two lanes merge in arrival order, so only data beats continue a write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_write <= 1'b0;
    end else if (in_wrreq) begin
      in_write <= !inb.eop;
    end else if (in_accept && !inb.sop && inb.eop && in_write) begin
      in_write <= 1'b0;
    end
  end

  // Requests to the master
  addr_t  in_addr;
  wbeat_t w_in;

  assign in_addr = '{
          id: inb.hdr.src[ID_W-1:0],
          addr: local_address(cfg.local_base, inb.hdr.addr),
          len: inb.hdr.len,
          prot: inb.hdr.prot
      };
  assign w_in = '{data: inb.data, strb: inb.be, last: inb.eop};

  // Output stages to the master. Each channel has a port register and one skid
  // entry behind it, so every AXI output comes from a flop and a channel still
  // moves one beat per cycle while local memory is ready.
  addr_t  ar_port;
  addr_t  aw_port;
  wbeat_t w_port;

  atl_reg_slice #(
      .WIDTH($bits(addr_t))
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_en  (port_en),
      .in_valid (in_read),
      .in_ready (ar_room),
      .in_data  (in_addr),
      .out_valid(m_axi.arvalid),
      .out_ready(m_axi.arready),
      .out_data (ar_port)
  );

  atl_reg_slice #(
      .WIDTH($bits(addr_t))
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_en  (port_en),
      .in_valid (in_wrreq),
      .in_ready (aw_room),
      .in_data  (in_addr),
      .out_valid(m_axi.awvalid),
      .out_ready(m_axi.awready),
      .out_data (aw_port)
  );

  atl_reg_slice #(
      .WIDTH($bits(wbeat_t))
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_en  (port_en),
      .in_valid (w_push),
      .in_ready (w_room),
      .in_data  (w_in),
      .out_valid(m_axi.wvalid),
      .out_ready(m_axi.wready),
      .out_data (w_port)
  );

  assign m_axi.arid    = ar_port.id;
  assign m_axi.araddr  = ar_port.addr;
  assign m_axi.arlen   = 8'(ar_port.len);
  assign m_axi.arsize  = AXI_SIZE_64B;
  assign m_axi.arburst = AXI_BURST_INCR;
  assign m_axi.arlock  = 1'b0;
  assign m_axi.arcache = 4'd0;
  assign m_axi.arprot  = ar_port.prot;
  assign m_axi.awid    = aw_port.id;
  assign m_axi.awaddr  = aw_port.addr;
  assign m_axi.awlen   = 8'(aw_port.len);
  assign m_axi.awsize  = AXI_SIZE_64B;
  assign m_axi.awburst = AXI_BURST_INCR;
  assign m_axi.awlock  = 1'b0;
  assign m_axi.awcache = 4'd0;
  assign m_axi.awprot  = aw_port.prot;
  assign m_axi.wdata   = w_port.data;
  assign m_axi.wstrb   = w_port.strb;
  assign m_axi.wlast   = w_port.last;

  // Request context
  ctx_t              ctx_in;
  logic              ctx_rd_en;
  logic [SLOT_W-1:0] ctx_rd_addr;
  logic [      31:0] ctx_rd_data;

  assign ctx_in = '{
          write: in_wrreq,
          src: inb.hdr.src,
          len: inb.hdr.len,
          tclass: inb.hdr.tclass,
          session: inb.hdr.session,
          gen: inb.hdr.gen,
          tag: inb.hdr.tag
      };

  atl_ram_1r1w #(
      .WORDS(NUM_SLOTS),
      .WIDTH(32)
  ) u_ctx (
      .clk    (clk),
      .rd_en  (ctx_rd_en),
      .rd_addr(ctx_rd_addr),
      .rd_data(ctx_rd_data),
      .wr_en  (alloc),
      .wr_addr(free_slot),
      .wr_data(ctx_in),
      .wr_mask('1)
  );

  // R and B register slices
  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [DATA_W-1:0] data;
    logic [1:0]        resp;
    logic              last;
  } rbeat_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
  } bbeat_t;

  localparam int unsigned SLICE_DEPTH = 2;
  localparam int unsigned SLICE_CNT_W = $clog2(SLICE_DEPTH + 1);

  rbeat_t                   r_beat;
  logic                     r_valid;
  logic                     r_take;
  bbeat_t                   b_beat;
  logic                     b_valid;
  logic                     b_take;
  logic                     b_push;
  logic   [SLICE_CNT_W-1:0] b_count;
  logic   [SLICE_CNT_W-1:0] b_count_next;
  logic                     bready_q;

  // The B ready is a flop set from the slice occupancy after this cycle's
  // push and pop, so a full slice never sees another beat.
  assign b_push = m_axi.bvalid & bready_q;
  assign b_count_next = b_count + SLICE_CNT_W'(b_push) - SLICE_CNT_W'(b_valid & b_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= port_en & (b_count_next != SLICE_CNT_W'(SLICE_DEPTH));
    end
  end

  assign m_axi.bready = bready_q;

  // The R head stays valid when port_en falls, because its ID starts the list
  // lookup and the response push behind it, and rready is the gated flop
  // instead. The registers load whenever they are free, so only the valid bits
  // wait on the lookup.
  atl_reg_slice #(
      .WIDTH     ($bits(rbeat_t)),
      .GATE_VALID(1'b0),
      .GATE_READY(1'b1),
      .EAGER_LOAD(1'b1)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_en  (port_en),
      .in_valid (m_axi.rvalid),
      .in_ready (m_axi.rready),
      .in_data  ({m_axi.rid, m_axi.rdata, m_axi.rresp, m_axi.rlast}),
      .out_valid(r_valid),
      .out_ready(r_take),
      .out_data (r_beat)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // The slice is never full while its ready is high
  atl_fifo #(
      .DEPTH(SLICE_DEPTH),
      .WIDTH($bits(bbeat_t))
  ) u_b_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (b_push),
      .in_ready (),
      .in_data  ({m_axi.bid, m_axi.bresp}),
      .out_valid(b_valid),
      .out_ready(b_take),
      .out_data (b_beat),
      .count    (b_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Slot lists per ID
  logic [SLOT_W-1:0] rd_slot;
  logic [SLOT_W-1:0] wr_slot;
  logic              r_accept;
  logic              r_last;
  logic              b_accept;

  atl_completer_lists #(
      .NUM_SLOTS(NUM_SLOTS),
      .ID_W     (ID_W)
  ) u_lists (
      .clk         (clk),
      .rst_n       (rst_n),
      .append_valid(alloc),
      .append_write(in_wrreq),
      .append_id   (in_addr.id),
      .append_slot (free_slot),
      .rd_id       (r_beat.id),
      .rd_pop      (r_last),
      .rd_head     (rd_slot),
      .wr_id       (b_beat.id),
      .wr_pop      (b_accept),
      .wr_head     (wr_slot)
  );

  // Read data chunks, four beats each
  logic [NUM_CHUNKS-1:0] chunk_busy;
  logic [   CHUNK_W-1:0] chunk_new;
  logic                  chunk_found;
  logic                  chunk_take;
  logic                  chunk_free_valid;
  logic [   CHUNK_W-1:0] chunk_free;
  logic [NUM_CHUNKS-1:0] chunk_release;
  logic                  data_rd_en;
  logic [   CHUNK_W+1:0] data_rd_addr;
  logic [    DATA_W-1:0] data_rd_data;
  logic [   CHUNK_W-1:0] r_chunk;

  always_comb begin
    chunk_new   = '0;
    chunk_found = 1'b0;
    for (int c = NUM_CHUNKS - 1; c >= 0; c--) begin
      if (!chunk_busy[c]) begin
        chunk_new   = CHUNK_W'(c);
        chunk_found = 1'b1;
      end
    end
  end

  // Read responses
  logic        r_late;
  logic        r_needs_chunk;
  rsp_status_e r_status;
  logic        rd_done_valid;
  logic        rd_done_ready;
  rd_done_t    rd_done_in;
  rd_done_t    rd_done_head;

  assign r_late = rd_timed_out;
  assign r_needs_chunk = !r_late && !rd_has_chunk;
  assign r_take = !r_needs_chunk || chunk_found;
  assign r_accept = r_valid & r_take;
  assign r_last = r_accept & r_beat.last;
  assign chunk_take = r_accept & r_needs_chunk;
  assign r_chunk = rd_has_chunk ? rd_chunk : chunk_new;
  assign r_status = (rd_status != RSP_OKAY) ? rd_status : status_of(r_beat.resp);

  assign rd_done_in = '{slot: rd_slot, chunk: r_chunk, status: r_status, beats_m1: rd_beat};

  atl_ram_1r1w #(
      .WORDS(NUM_CHUNKS * 4),
      .WIDTH(DATA_W)
  ) u_data (
      .clk    (clk),
      .rd_en  (data_rd_en),
      .rd_addr(data_rd_addr),
      .rd_data(data_rd_data),
      .wr_en  (r_accept & ~r_late),
      .wr_addr({r_chunk, rd_beat}),
      .wr_data(r_beat.data),
      .wr_mask('1)
  );

  // Every queued read response holds a chunk, so this queue cannot fill
  /* verilator lint_off PINCONNECTEMPTY */
  atl_fifo #(
      .DEPTH(NUM_CHUNKS),
      .WIDTH($bits(rd_done_t))
  ) u_rd_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_last & ~r_late),
      .in_ready (),
      .in_data  (rd_done_in),
      .out_valid(rd_done_valid),
      .out_ready(rd_done_ready),
      .out_data (rd_done_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Write responses
  logic     b_late;
  logic     wr_done_room;
  logic     wr_done_valid;
  logic     wr_done_ready;
  wr_done_t wr_done_in;
  wr_done_t wr_done_head;

  assign b_late     = wr_timed_out;
  assign b_take     = wr_done_room;
  assign b_accept   = b_valid & b_take;
  assign wr_done_in = '{slot: wr_slot, status: status_of(b_beat.resp)};

  /* verilator lint_off PINCONNECTEMPTY */
  atl_fifo #(
      .DEPTH(8),
      .WIDTH($bits(wr_done_t))
  ) u_wr_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (b_accept & ~b_late),
      .in_ready (wr_done_room),
      .in_data  (wr_done_in),
      .out_valid(wr_done_valid),
      .out_ready(wr_done_ready),
      .out_data (wr_done_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Local timeout
  logic [SLOT_W-1:0] due_slot;
  logic              due_cancel;
  logic              timeout_fired;
  logic              timeout_valid;
  logic              timeout_ready;
  logic [SLOT_W-1:0] timeout_slot;

  assign due_cancel = (r_last && (rd_slot == due_slot)) || (b_accept && (wr_slot == due_slot));

  atl_completer_timer #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .tick         (tick.tick),
      .epoch_ticks  (cfg.local_epoch_ticks),
      .alloc_valid  (alloc),
      .alloc_slot   (free_slot),
      .waiting      (waiting),
      .due_slot     (due_slot),
      .due_cancel   (due_cancel),
      .timeout_valid(timeout_valid),
      .timeout_ready(timeout_ready),
      .timeout_slot (timeout_slot),
      .fired        (timeout_fired)
  );

  // Drain markers
  logic                  answer_valid;
  logic                  answer_take;
  atl_hdr_t              answer_hdr;
  logic                  sent_valid;
  logic     [SLOT_W-1:0] sent_slot;
  logic                  markers_open;

  atl_completer_drain #(
      .NUM_SLOTS  (NUM_SLOTS),
      .NUM_MARKERS(NUM_MARKERS)
  ) u_drain (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (alloc),
      .alloc_slot  (free_slot),
      .alloc_src   (inb.hdr.src),
      .unanswered  (unanswered),
      .sent_valid  (sent_valid),
      .sent_slot   (sent_slot),
      .marker_room (marker_room),
      .marker_valid(in_marker),
      .marker_hdr  (inb.hdr),
      .answer_valid(answer_valid),
      .answer_hdr  (answer_hdr),
      .answer_take (answer_take),
      .open_any    (markers_open)
  );

  // Response transmit
  logic tx_busy;

  atl_completer_tx #(
      .NUM_SLOTS (NUM_SLOTS),
      .NUM_CHUNKS(NUM_CHUNKS),
      .DATA_W    (DATA_W)
  ) u_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .src_node        (src_node),
      .rd_valid        (rd_done_valid),
      .rd_ready        (rd_done_ready),
      .rd_slot         (rd_done_head.slot),
      .rd_chunk        (rd_done_head.chunk),
      .rd_status       (rd_done_head.status),
      .rd_beats_m1     (rd_done_head.beats_m1),
      .wr_valid        (wr_done_valid),
      .wr_ready        (wr_done_ready),
      .wr_slot         (wr_done_head.slot),
      .wr_status       (wr_done_head.status),
      .timeout_valid   (timeout_valid),
      .timeout_ready   (timeout_ready),
      .timeout_slot    (timeout_slot),
      .answer_valid    (answer_valid),
      .answer_take     (answer_take),
      .answer_hdr      (answer_hdr),
      .ctx_rd_en       (ctx_rd_en),
      .ctx_rd_addr     (ctx_rd_addr),
      .ctx_rd_data     (ctx_rd_data),
      .data_rd_en      (data_rd_en),
      .data_rd_addr    (data_rd_addr),
      .data_rd_data    (data_rd_data),
      .sent_valid      (sent_valid),
      .sent_slot       (sent_slot),
      .chunk_free_valid(chunk_free_valid),
      .chunk_free      (chunk_free),
      .cpl_data        (cpl_data),
      .busy            (tx_busy)
  );

  // Slot flags
  atl_completer_slots #(
      .NUM_SLOTS (NUM_SLOTS),
      .NUM_CHUNKS(NUM_CHUNKS)
  ) u_slots (
      .clk         (clk),
      .rst_n       (rst_n),
      .free_slot   (free_slot),
      .free_found  (free_found),
      .alloc       (alloc),
      .r_accept    (r_accept),
      .r_last      (r_beat.last),
      .rd_slot     (rd_slot),
      .chunk_take  (chunk_take),
      .chunk_new   (chunk_new),
      .r_status    (r_status),
      .rd_timed_out(rd_timed_out),
      .rd_has_chunk(rd_has_chunk),
      .rd_chunk    (rd_chunk),
      .rd_beat     (rd_beat),
      .rd_status   (rd_status),
      .b_accept    (b_accept),
      .wr_slot     (wr_slot),
      .wr_timed_out(wr_timed_out),
      .sent_valid  (sent_valid),
      .sent_slot   (sent_slot),
      .fire_valid  (timeout_fired),
      .fire_slot   (due_slot),
      .busy        (busy),
      .waiting     (waiting),
      .unanswered  (unanswered)
  );

  // Chunk ownership
  always_comb begin
    chunk_release = '0;
    if (chunk_free_valid) begin
      chunk_release[chunk_free] = 1'b1;
    end
    if (r_last && r_late && rd_has_chunk) begin
      chunk_release[rd_chunk] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_busy <= '0;
    end else if (chunk_take || (chunk_release != '0)) begin
      chunk_busy <= (chunk_busy & ~chunk_release) | (NUM_CHUNKS'(chunk_take) << chunk_new);
    end
  end

  // Event pulses
  always_comb begin
    evt = '0;
    evt.cpl_local_timeout = timeout_fired;
    evt.cpl_late_dropped[0] = r_last & r_late;
    evt.cpl_late_dropped[1] = b_accept & b_late;
  end

  assign pwr.completer_busy = (|busy) | markers_open | tx_busy | in_write |
      m_axi.arvalid | !ar_room | m_axi.awvalid | !aw_room | m_axi.wvalid | !w_room | r_valid |
      b_valid | rd_done_valid | wr_done_valid | timeout_valid;

endmodule

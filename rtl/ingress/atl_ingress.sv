// The request ingress takes AXI4 reads and writes and turns them into link requests.
// Reads enter the pipeline as they arrive and writes once their W data is in
// the write data buffer. The pipeline checks, maps and allocates one request per
// cycle, and the TX stage sends the request queue in order on the table's grant.
module atl_ingress #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    parameter int unsigned NUM_SLOTS = atl_pkg::NUM_SLOTS,
    parameter int unsigned DATA_W = atl_pkg::DATA_W,
    parameter int unsigned WBUF_BEATS = 32,
    parameter int unsigned STAGE_DEPTH = 8,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned DEST_W = $clog2(NUM_DEST),
    localparam int unsigned STRB_W = DATA_W / 8,
    localparam int unsigned BUF_W = DATA_W + STRB_W,
    localparam int unsigned SLOT_W = $clog2(WBUF_BEATS),
    localparam int unsigned MAX_BEATS = atl_pkg::MAX_BEATS,
    localparam int unsigned LEN_W = atl_pkg::LEN_W,
    localparam int unsigned GEN_W = atl_pkg::GEN_W,
    localparam int unsigned CLASS_W = atl_pkg::CLASS_W
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    port_en,
    // The configuration is shared by every unit and ingress reads four of its fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  atl_pkg::atl_cfg_t                       cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [atl_pkg::NODE_W-1:0] src_node,
    output atl_pkg::atl_evt_t                       evt,

    atl_axi_if.slave_req     axi,
    atl_tbl_if.ingress       tbl,
    atl_hlookup_if.client    hl_alloc_next,
    atl_hlookup_if.client    hl_alloc,
    atl_hlookup_if.client    hl_tx_next,
    atl_hlookup_if.client    hl_tx,
    atl_alloc_if.ingress     alloc,
    atl_rob_alloc_if.ingress rob,
    atl_cpl_if.source        cpl,
    atl_pwr_if.ingress       pwr,
    atl_drain_if.ingress     drain,
    atl_tx_if.ingress        tx,
    atl_msg_if.source        tx_hdr,
    atl_msg_if.source        tx_data
);

  // Staged write head
  logic                             aw_head_valid;
  logic                             aw_head_pop;
  logic [     ID_W-1:0]             aw_head_id;
  logic [         63:0]             aw_head_addr;
  logic [          7:0]             aw_head_len;
  logic [          2:0]             aw_head_prot;
  logic                             aw_head_supported;
  logic [MAX_BEATS-1:0][SLOT_W-1:0] aw_head_slots;

  // Allocation to the request queue
  logic                             push_valid;
  logic                             push_ready;
  logic                             push_write;
  logic [    TAG_W-1:0]             push_tag;
  logic [    GEN_W-1:0]             push_gen;
  logic [   DEST_W-1:0]             push_dest;
  logic [  CLASS_W-1:0]             push_tclass;
  logic [    LEN_W-1:0]             push_len;
  logic [          2:0]             push_prot;
  logic [         63:0]             push_addr;
  logic [MAX_BEATS-1:0][SLOT_W-1:0] push_slots;

  // Write data buffer release and read
  logic                             alloc_free_valid;
  logic [MAX_BEATS-1:0][SLOT_W-1:0] alloc_free_slots;
  logic [    LEN_W-1:0]             alloc_free_len;
  logic                             tx_free_valid;
  logic [MAX_BEATS-1:0][SLOT_W-1:0] tx_free_slots;
  logic [    LEN_W-1:0]             tx_free_len;
  logic                             beat_free_valid;
  logic [   SLOT_W-1:0]             beat_free_slot;
  logic                             buf_rd_en;
  logic [   SLOT_W-1:0]             buf_rd_slot;
  logic [    BUF_W-1:0]             buf_rd_data;

  logic                             local_unsupported;
  logic                             local_decode;
  logic                             local_dest_failed;
  logic                             local_tags_quarantined;
  logic                             wbuf_busy;
  logic                             pipe_busy;
  logic                             tx_busy;

  atl_ingress_wbuf #(
      .ID_W       (ID_W),
      .DATA_W     (DATA_W),
      .WBUF_BEATS (WBUF_BEATS),
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_wbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_en         (port_en),
      .aw_valid        (axi.awvalid),
      .aw_ready        (axi.awready),
      .aw_id           (axi.awid),
      .aw_addr         (axi.awaddr),
      .aw_len          (axi.awlen),
      .aw_size         (axi.awsize),
      .aw_burst        (axi.awburst),
      .aw_prot         (axi.awprot),
      .w_valid         (axi.wvalid),
      .w_ready         (axi.wready),
      .w_data          (axi.wdata),
      .w_strb          (axi.wstrb),
      .head_valid      (aw_head_valid),
      .head_pop        (aw_head_pop),
      .head_id         (aw_head_id),
      .head_addr       (aw_head_addr),
      .head_len        (aw_head_len),
      .head_prot       (aw_head_prot),
      .head_supported  (aw_head_supported),
      .head_slots      (aw_head_slots),
      .alloc_free_valid(alloc_free_valid),
      .alloc_free_slots(alloc_free_slots),
      .alloc_free_len  (alloc_free_len),
      .tx_free_valid   (tx_free_valid),
      .tx_free_slots   (tx_free_slots),
      .tx_free_len     (tx_free_len),
      .beat_free_valid (beat_free_valid),
      .beat_free_slot  (beat_free_slot),
      .rd_en           (buf_rd_en),
      .rd_slot         (buf_rd_slot),
      .rd_data         (buf_rd_data),
      .busy            (wbuf_busy)
  );

  atl_ingress_pipe #(
      .NUM_TAGS (NUM_TAGS),
      .ID_W     (ID_W),
      .NUM_DEST (NUM_DEST),
      .NUM_SLOTS(NUM_SLOTS),
      .SLOT_W   (SLOT_W)
  ) u_pipe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_en               (port_en),
      .aperture_base         (cfg.aperture_base),
      .window_shift          (cfg.window_shift),
      .ar_valid              (axi.arvalid),
      .ar_ready              (axi.arready),
      .ar_id                 (axi.arid),
      .ar_addr               (axi.araddr),
      .ar_len                (axi.arlen),
      .ar_size               (axi.arsize),
      .ar_burst              (axi.arburst),
      .ar_prot               (axi.arprot),
      .aw_head_valid         (aw_head_valid),
      .aw_head_pop           (aw_head_pop),
      .aw_head_id            (aw_head_id),
      .aw_head_addr          (aw_head_addr),
      .aw_head_len           (aw_head_len),
      .aw_head_prot          (aw_head_prot),
      .aw_head_supported     (aw_head_supported),
      .aw_head_slots         (aw_head_slots),
      .tbl                   (tbl),
      .hl_alloc_next         (hl_alloc_next),
      .hl_alloc              (hl_alloc),
      .alloc                 (alloc),
      .rob                   (rob),
      .cpl                   (cpl),
      .lp_block              (pwr.lp_block),
      .push_valid            (push_valid),
      .push_ready            (push_ready),
      .push_write            (push_write),
      .push_tag              (push_tag),
      .push_gen              (push_gen),
      .push_dest             (push_dest),
      .push_tclass           (push_tclass),
      .push_len              (push_len),
      .push_prot             (push_prot),
      .push_addr             (push_addr),
      .push_slots            (push_slots),
      .free_valid            (alloc_free_valid),
      .free_slots            (alloc_free_slots),
      .free_len              (alloc_free_len),
      .local_unsupported     (local_unsupported),
      .local_decode          (local_decode),
      .local_dest_failed     (local_dest_failed),
      .local_tags_quarantined(local_tags_quarantined),
      .busy                  (pipe_busy)
  );

  atl_ingress_tx #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_DEST(NUM_DEST),
      .DATA_W  (DATA_W),
      .SLOT_W  (SLOT_W)
  ) u_tx (
      .clk            (clk),
      .rst_n          (rst_n),
      .session_valid  (cfg.session_valid),
      .session        (cfg.session),
      .src_node       (src_node),
      .lp_block       (pwr.lp_block),
      .push_valid     (push_valid),
      .push_ready     (push_ready),
      .push_write     (push_write),
      .push_tag       (push_tag),
      .push_gen       (push_gen),
      .push_dest      (push_dest),
      .push_tclass    (push_tclass),
      .push_len       (push_len),
      .push_prot      (push_prot),
      .push_addr      (push_addr),
      .push_slots     (push_slots),
      .drain          (drain),
      .tx             (tx),
      .hl_tx_next     (hl_tx_next),
      .hl_tx          (hl_tx),
      .tx_hdr         (tx_hdr),
      .tx_data        (tx_data),
      .rd_en          (buf_rd_en),
      .rd_slot        (buf_rd_slot),
      .rd_data        (buf_rd_data),
      .free_valid     (tx_free_valid),
      .free_slots     (tx_free_slots),
      .free_len       (tx_free_len),
      .beat_free_valid(beat_free_valid),
      .beat_free_slot (beat_free_slot),
      .busy           (tx_busy)
  );

  // Idle and power
  assign pwr.axi_activity = axi.arvalid || axi.awvalid || axi.wvalid;
  assign pwr.ingress_busy = wbuf_busy || pipe_busy || tx_busy;

  // Event pulses
  always_comb begin
    evt = '0;
    evt.local_unsupported = local_unsupported;
    evt.local_decode = local_decode;
    evt.local_dest_failed = local_dest_failed;
    evt.local_tags_quarantined = local_tags_quarantined;
  end

endmodule

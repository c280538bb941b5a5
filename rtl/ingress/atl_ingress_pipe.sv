// The ingress pipeline takes one read or staged write per cycle.
// Stage 0 registers the pick and takes the offset into the aperture, stage 1
// decodes the window and reads the map RAM, stage 2 resolves the map entry and
// the class, and stage 3 only shows its destination to the health manager. Stage
// 4 judges the request against its destination's state in that cycle, allocates
// a link tag or a local token from the ingress's own credits, and completes local
// errors, while link requests go on to the request queue.
module atl_ingress_pipe #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    parameter int unsigned NUM_SLOTS = atl_pkg::NUM_SLOTS,
    parameter int unsigned SLOT_W = 5,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned DEST_W = $clog2(NUM_DEST),
    localparam int unsigned SLOT_CNT_W = $clog2(NUM_SLOTS + 1),
    localparam int unsigned TOKEN_W = TAG_W + 1,
    localparam int unsigned NUM_LOCAL = NUM_TAGS / 8,
    localparam int unsigned LOCAL_W = (NUM_LOCAL > 1) ? $clog2(NUM_LOCAL) : 1,
    localparam int unsigned MAX_BEATS = atl_pkg::MAX_BEATS,
    localparam int unsigned LEN_W = atl_pkg::LEN_W,
    localparam int unsigned GEN_W = atl_pkg::GEN_W,
    localparam int unsigned CLASS_W = atl_pkg::CLASS_W
) (
    input logic        clk,
    input logic        rst_n,
    input logic        port_en,
    input logic [63:0] aperture_base,
    input logic [ 5:0] window_shift,

    // AR
    input  logic            ar_valid,
    output logic            ar_ready,
    input  logic [ID_W-1:0] ar_id,
    input  logic [    63:0] ar_addr,
    input  logic [     7:0] ar_len,
    input  logic [     2:0] ar_size,
    input  logic [     1:0] ar_burst,
    input  logic [     2:0] ar_prot,

    // Staged write with complete data
    input  logic                             aw_head_valid,
    output logic                             aw_head_pop,
    input  logic [     ID_W-1:0]             aw_head_id,
    input  logic [         63:0]             aw_head_addr,
    input  logic [          7:0]             aw_head_len,
    input  logic [          2:0]             aw_head_prot,
    input  logic                             aw_head_supported,
    input  logic [MAX_BEATS-1:0][SLOT_W-1:0] aw_head_slots,

          atl_tbl_if.ingress       tbl,
          atl_hlookup_if.client    hl_alloc_next,
          atl_hlookup_if.client    hl_alloc,
          atl_alloc_if.ingress     alloc,
          atl_rob_alloc_if.ingress rob,
          atl_cpl_if.source        cpl,
    input logic                    lp_block,

    // Link request into the request queue
    output logic                             push_valid,
    input  logic                             push_ready,
    output logic                             push_write,
    output logic [    TAG_W-1:0]             push_tag,
    output logic [    GEN_W-1:0]             push_gen,
    output logic [   DEST_W-1:0]             push_dest,
    output logic [  CLASS_W-1:0]             push_tclass,
    output logic [    LEN_W-1:0]             push_len,
    output logic [          2:0]             push_prot,
    output logic [         63:0]             push_addr,
    output logic [MAX_BEATS-1:0][SLOT_W-1:0] push_slots,

    // Buffered beats of a write that completed locally
    output logic                             free_valid,
    output logic [MAX_BEATS-1:0][SLOT_W-1:0] free_slots,
    output logic [    LEN_W-1:0]             free_len,

    output logic local_unsupported,
    output logic local_decode,
    output logic local_dest_failed,
    output logic local_tags_quarantined,
    output logic busy
);

  import atl_pkg::*;

  localparam int unsigned NUM_WINDOWS = 1024;
  localparam int unsigned WINDOW_W = $clog2(NUM_WINDOWS);
  localparam int unsigned CLASS_ENTRIES = 1 << ID_W;
  localparam int unsigned AR_W = ID_W + 64 + 8 + 3 + 1;
  localparam int unsigned AR_DEPTH = 2;
  localparam int unsigned AR_CNT_W = $clog2(AR_DEPTH + 1);

  // The window shift tops out at 63, so the offset within a window never sets
  // bit 63, and stage 2 resolves only the first three error codes. Stages 2 to
  // 4 keep just the bits that can be set, because synthesis ties off a register
  // without reset that only ever loads zero.
  localparam int unsigned OFFSET_W = AXI_ADDR_W - 1;
  localparam int unsigned STAGE_CODE_W = 2;

  typedef logic [MAX_BEATS-1:0][SLOT_W-1:0] slots_t;

  typedef struct packed {
    logic            write;
    logic [ID_W-1:0] id;
    logic [7:0]      axi_len;
    logic [2:0]      prot;
    logic            supported;
    slots_t          slots;
    logic [63:0]     addr;
  } s0_t;

  typedef struct packed {
    logic            write;
    logic [ID_W-1:0] id;
    logic [7:0]      axi_len;
    logic [2:0]      prot;
    logic            supported;
    slots_t          slots;
    logic            below;
    logic [63:0]     offset;
  } s1_t;

  typedef struct packed {
    logic                write;
    logic [ID_W-1:0]     id;
    logic [7:0]          axi_len;
    logic [2:0]          prot;
    logic                supported;
    slots_t              slots;
    logic                outside;
    logic [WINDOW_W-1:0] window;
    logic [OFFSET_W-1:0] addr;
  } s2_t;

  typedef struct packed {
    logic                    write;
    logic [ID_W-1:0]         id;
    logic [7:0]              axi_len;
    logic [2:0]              prot;
    slots_t                  slots;
    logic [STAGE_CODE_W-1:0] code;
    logic [DEST_W-1:0]       dest;
    logic [CLASS_W-1:0]      tclass;
    logic [OFFSET_W-1:0]     addr;
  } mapped_t;

  typedef struct packed {
    logic              valid;
    logic [DEST_W-1:0] dest;
  } map_entry_t;

  // AR skid queue
  logic                          ar_push;
  logic                          ar_pop;
  logic                          ar_out_valid;
  logic                          ar_out_ready;
  logic        [       AR_W-1:0] ar_out_data;
  logic        [       ID_W-1:0] ar_q_id;
  logic        [           63:0] ar_q_addr;
  logic        [            7:0] ar_q_len;
  logic        [            2:0] ar_q_prot;
  logic                          ar_q_supported;
  logic                          ar_supported;
  logic        [   AR_CNT_W-1:0] ar_count;
  logic        [   AR_CNT_W-1:0] ar_count_next;

  // Stages
  logic                          s0_valid;
  logic                          s1_valid;
  logic                          s2_valid;
  logic                          s3_valid;
  logic                          s4_valid;
  s0_t                           s0;
  s1_t                           s1;
  s2_t                           s2;
  mapped_t                       s3;
  mapped_t                       s4;
  s0_t                           s0_in;
  s1_t                           s1_in;
  s2_t                           s2_in;
  mapped_t                       s3_in;
  logic                          s0_load;
  logic                          s0_adv;
  logic                          s1_adv;
  logic                          s2_adv;
  logic                          s3_adv;
  logic                          s4_adv;
  logic                          s4_fresh;
  logic                          pick_aw;
  logic                          prefer_aw;

  // Tables
  logic        [NUM_WINDOWS-1:0] map_valid;
  logic        [    CLASS_W-1:0] class_table    [CLASS_ENTRIES];
  logic                          tbl_take;
  logic                          tbl_busy;
  logic                          tbl_sel_q;
  logic                          tbl_valid_q;
  logic        [    CLASS_W-1:0] tbl_class_q;
  logic                          map_en;
  logic                          map_we;
  logic        [   WINDOW_W-1:0] map_addr;
  logic        [     DEST_W-1:0] map_rdata;
  logic                          map_fresh;
  map_entry_t                    map_entry;
  map_entry_t                    map_hold;

  // Stage 1 address decode
  logic        [           63:0] window_full;
  logic        [   OFFSET_W-1:0] addr_mask;
  logic                          outside;

  // Stage 4 decisions
  dest_state_e                   s4_state;
  logic                          dest_down;
  logic                          link_wanted;
  logic                          rsv_ok;
  logic                          link_go;
  logic                          local_go;
  err_code_e                     stage_code;
  err_code_e                     local_code;

  // Credits of the reorder buffer
  logic        [ SLOT_CNT_W-1:0] rsv_count_q;
  logic        [ SLOT_CNT_W-1:0] rsv_take;
  logic        [  NUM_LOCAL-1:0] local_free_q;
  logic        [  NUM_LOCAL-1:0] local_returned;
  logic                          local_valid;
  logic        [    LOCAL_W-1:0] local_index;
  logic        [    TOKEN_W-1:0] local_token;

  // Aperture offset with the borrow in bit 64. Synthesis builds a plain 65-bit
  // subtract as one carry chain that misses the clock, so we split it at bit 32
  // and pick the upper half by the lower borrow.
  function automatic logic [64:0] aperture_offset(input logic [63:0] addr, input logic [63:0] base);
    logic [32:0] low;
    logic [32:0] high;
    logic [32:0] high_borrow;
    low = {1'b0, addr[31:0]} - {1'b0, base[31:0]};
    high = {1'b0, addr[63:32]} - {1'b0, base[63:32]};
    high_borrow = {1'b0, addr[63:32]} + {1'b1, ~base[63:32]};
    return {low[32] ? high_borrow : high, low[31:0]};
  endfunction

  function automatic logic down(input dest_state_e state);
    return (state == DEST_FAILED) || (state == DEST_DRAINING);
  endfunction

  // AR check and skid queue
  atl_ingress_check u_ar_check (
      .addr     (ar_addr[11:0]),
      .len      (ar_len),
      .size     (ar_size),
      .burst    (ar_burst),
      .supported(ar_supported)
  );

  assign ar_push = ar_valid && ar_ready;

  // ARREADY already holds the room of the queue
  /* verilator lint_off PINCONNECTEMPTY */
  atl_fifo #(
      .DEPTH(AR_DEPTH),
      .WIDTH(AR_W)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_push),
      .in_ready (),
      .in_data  ({ar_id, ar_addr, ar_len, ar_prot, ar_supported}),
      .out_valid(ar_out_valid),
      .out_ready(ar_out_ready),
      .out_data (ar_out_data),
      .count    (ar_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {ar_q_id, ar_q_addr, ar_q_len, ar_q_prot, ar_q_supported} = ar_out_data;

  // Round-robin pick between reads and staged writes
  assign pick_aw = aw_head_valid && (!ar_out_valid || prefer_aw);
  assign s0_load = (ar_out_valid || aw_head_valid) && (!s0_valid || s0_adv);
  assign aw_head_pop = s0_load && pick_aw;
  assign ar_out_ready = s0_load && !pick_aw;

  // ARREADY for the next cycle counts the pop of this cycle
  assign ar_pop = ar_out_valid && ar_out_ready;
  assign ar_count_next = ar_count + AR_CNT_W'(ar_push) - AR_CNT_W'(ar_pop);

  always_ff @(posedge clk) begin
    ar_ready <= port_en && (ar_count_next != AR_CNT_W'(AR_DEPTH));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_aw <= 1'b0;
    end else if (s0_load) begin
      prefer_aw <= !pick_aw;
    end
  end

  always_comb begin
    s0_in = '0;
    if (pick_aw) begin
      s0_in.write     = 1'b1;
      s0_in.id        = aw_head_id;
      s0_in.axi_len   = aw_head_len;
      s0_in.prot      = aw_head_prot;
      s0_in.supported = aw_head_supported;
      s0_in.slots     = aw_head_slots;
      s0_in.addr      = aw_head_addr;
    end else begin
      s0_in.id        = ar_q_id;
      s0_in.axi_len   = ar_q_len;
      s0_in.prot      = ar_q_prot;
      s0_in.supported = ar_q_supported;
      s0_in.addr      = ar_q_addr;
    end
  end

  // Stage 0 aperture offset

  // The queues and stage 0 hold the raw AXI address, so the subtract starts
  // from a register. It does not fit behind the address pins, which arrive late
  // in the cycle, nor behind the pick.
  assign s0_adv = s0_valid && (!s1_valid || s1_adv);

  always_comb begin
    s1_in                       = '0;
    s1_in.write                 = s0.write;
    s1_in.id                    = s0.id;
    s1_in.axi_len               = s0.axi_len;
    s1_in.prot                  = s0.prot;
    s1_in.supported             = s0.supported;
    s1_in.slots                 = s0.slots;
    {s1_in.below, s1_in.offset} = aperture_offset(s0.addr, aperture_base);
  end

  // Stage 1 window and map read
  assign window_full = s1.offset >> window_shift;
  assign addr_mask = ~({OFFSET_W{1'b1}} << window_shift);
  assign outside = s1.below || (window_full[63:WINDOW_W] != '0);

  always_comb begin
    s2_in           = '0;
    s2_in.write     = s1.write;
    s2_in.id        = s1.id;
    s2_in.axi_len   = s1.axi_len;
    s2_in.prot      = s1.prot;
    s2_in.supported = s1.supported;
    s2_in.slots     = s1.slots;
    s2_in.outside   = outside;
    s2_in.window    = window_full[WINDOW_W-1:0];
    s2_in.addr      = s1.offset[OFFSET_W-1:0] & addr_mask;
  end

  // Register accesses take the map port for one cycle and hold stage 1
  assign tbl_take = tbl.req_valid && !tbl_busy;
  assign s1_adv   = s1_valid && !tbl_take && (!s2_valid || s2_adv);

  assign map_en   = tbl_take ? !tbl.req_sel : (s1_adv && s1.supported && !outside);
  assign map_we   = tbl_take && tbl.req_write;
  assign map_addr = tbl_take ? tbl.req_index : window_full[WINDOW_W-1:0];

  atl_ram_1p #(
      .WORDS(NUM_WINDOWS),
      .WIDTH(DEST_W)
  ) u_map (
      .clk  (clk),
      .en   (map_en),
      .we   (map_we),
      .addr (map_addr),
      .wdata(tbl.req_wdata[DEST_W-1:0]),
      .rdata(map_rdata)
  );

  // Valid bits live in flops so that reset leaves every window unmapped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_valid <= '0;
    end else if (tbl_take && tbl.req_write && !tbl.req_sel) begin
      map_valid[tbl.req_index] <= tbl.req_wdata[WINDOW_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < CLASS_ENTRIES; id++) begin
        class_table[id] <= '0;
      end
    end else if (tbl_take && tbl.req_write && tbl.req_sel && (tbl.req_index < 10'(CLASS_ENTRIES))) begin
      class_table[tbl.req_index[ID_W-1:0]] <= tbl.req_wdata[CLASS_W-1:0];
    end
  end

  // Register access answer, one cycle after the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl_busy <= 1'b0;
    end else begin
      tbl_busy <= tbl_take;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_take) begin
      tbl_sel_q   <= tbl.req_sel;
      tbl_valid_q <= map_valid[tbl.req_index];
      tbl_class_q <= class_table[tbl.req_index[ID_W-1:0]];
    end
  end

  assign tbl.ack = tbl_busy;
  assign tbl.ack_rdata = tbl_sel_q ? 16'(tbl_class_q) : 16'({tbl_valid_q, map_rdata});

  // Stage 2 map entry and class

  // A register access can overwrite the RAM output while stage 2 waits, so we
  // keep the entry from its first cycle.
  assign map_entry = map_fresh ? '{valid: map_valid[s2.window], dest: map_rdata} : map_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_fresh <= 1'b0;
    end else begin
      map_fresh <= s1_adv;
    end
  end

  always_ff @(posedge clk) begin
    if (map_fresh) begin
      map_hold <= map_entry;
    end
  end

  always_comb begin
    s3_in         = '0;
    s3_in.write   = s2.write;
    s3_in.id      = s2.id;
    s3_in.axi_len = s2.axi_len;
    s3_in.prot    = s2.prot;
    s3_in.slots   = s2.slots;
    s3_in.dest    = map_entry.dest;
    s3_in.tclass  = class_table[s2.id];
    s3_in.addr    = s2.addr;
    if (!s2.supported) begin
      s3_in.code = STAGE_CODE_W'(ERR_UNSUPPORTED);
    end else if (s2.outside || !map_entry.valid) begin
      s3_in.code = STAGE_CODE_W'(ERR_DECODE);
    end else begin
      s3_in.code = STAGE_CODE_W'(ERR_NONE);
    end
  end

  assign s2_adv = s2_valid && (!s3_valid || s3_adv);

  // Stage 3 destination lookup
  assign hl_alloc_next.dest = s3.dest;
  assign s3_adv = s3_valid && (!s4_valid || s4_adv);

  // Stage 4 allocation

  // Both health answers are flops that hold the destination's state of this
  // cycle. In its first cycle stage 4 takes the answer to the destination that
  // stage 3 showed, and from then on the one to its own.
  assign hl_alloc.dest = s4.dest;
  assign s4_state = s4_fresh ? hl_alloc_next.state : hl_alloc.state;
  assign dest_down = down(s4_state);
  assign stage_code = err_code_e'(ERR_W'(s4.code));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_fresh <= 1'b0;
    end else begin
      s4_fresh <= s3_adv;
    end
  end

  // An empty free list is waited out unless every tag in use is quarantined
  assign link_wanted = (stage_code == ERR_NONE) && !dest_down &&
      (alloc.free_valid || !alloc.all_quarantined);

  always_comb begin
    if (stage_code != ERR_NONE) begin
      local_code = stage_code;
    end else if (dest_down) begin
      local_code = ERR_DEST_FAILED;
    end else begin
      local_code = ERR_TAGS_QUARANTINED;
    end
  end

  assign rsv_ok = s4.write || (rsv_count_q > SLOT_CNT_W'(s4.axi_len[LEN_W-1:0]));
  assign link_go = s4_valid && link_wanted && alloc.free_valid && rsv_ok && push_ready && !lp_block;
  assign local_go = s4_valid && !link_wanted && local_valid && !lp_block;
  assign s4_adv = link_go || local_go;

  assign alloc.valid = link_go;
  assign alloc.tag = alloc.free_tag;
  assign alloc.gen = alloc.free_gen;
  assign alloc.id = s4.id;
  assign alloc.write = s4.write;
  assign alloc.len = s4.axi_len[LEN_W-1:0];
  assign alloc.dest = s4.dest;
  assign alloc.tclass = s4.tclass;
  assign alloc.prot = s4.prot;
  assign alloc.addr = AXI_ADDR_W'(s4.addr);

  assign rob.append_valid = s4_adv;
  assign rob.append_token = link_go ? {1'b0, alloc.free_tag} : local_token;
  assign rob.append_id = s4.id;
  assign rob.append_write = s4.write;
  assign rob.append_len = s4.axi_len[LEN_W-1:0];
  assign rob.append_axi_len = s4.axi_len;
  assign rob.append_reserve = link_go && !s4.write;

  assign cpl.valid = local_go;
  assign cpl.token = local_token;
  assign cpl.code = local_code;
  assign cpl.priority_return = 1'b0;

  assign push_valid = link_go;
  assign push_write = s4.write;
  assign push_tag = alloc.free_tag;
  assign push_gen = alloc.free_gen;
  assign push_dest = s4.dest;
  assign push_tclass = s4.tclass;
  assign push_len = s4.axi_len[LEN_W-1:0];
  assign push_prot = s4.prot;
  assign push_addr = AXI_ADDR_W'(s4.addr);
  assign push_slots = s4.slots;

  // Unsupported writes never buffered their beats
  assign free_valid = local_go && s4.write && (local_code != ERR_UNSUPPORTED);
  assign free_slots = s4.slots;
  assign free_len = s4.axi_len[LEN_W-1:0];

  assign local_unsupported = local_go && (local_code == ERR_UNSUPPORTED);
  assign local_decode = local_go && (local_code == ERR_DECODE);
  assign local_dest_failed = local_go && (local_code == ERR_DEST_FAILED);
  assign local_tags_quarantined = local_go && (local_code == ERR_TAGS_QUARANTINED);

  // Read slot reservations
  assign rsv_take = rob.append_reserve ? SLOT_CNT_W'(s4.axi_len[LEN_W-1:0]) + 1'b1 : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv_count_q <= SLOT_CNT_W'(NUM_SLOTS);
    end else if (rob.append_reserve || rob.rsv_return) begin
      rsv_count_q <= rsv_count_q - rsv_take + SLOT_CNT_W'(rob.rsv_return);
    end
  end

  // Local tokens, lowest free first
  assign local_valid = (local_free_q != '0);

  always_comb begin
    local_index = '0;
    for (int index = NUM_LOCAL - 1; index >= 0; index--) begin
      if (local_free_q[index]) begin
        local_index = LOCAL_W'(index);
      end
    end
  end

  assign local_token = TOKEN_W'(NUM_TAGS) + TOKEN_W'(local_index);

  always_comb begin
    local_returned = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (rob.local_return_valid[lane]) begin
        local_returned[rob.local_return_index[lane]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_free_q <= '1;
    end else if (local_go || (rob.local_return_valid != '0)) begin
      local_free_q <= (local_free_q & ~(NUM_LOCAL'(local_go) << local_index)) | local_returned;
    end
  end

  // Stage registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      if (s0_load || s0_adv) begin
        s0_valid <= s0_load;
      end
      if (s0_adv || s1_adv) begin
        s1_valid <= s0_adv;
      end
      if (s1_adv || s2_adv) begin
        s2_valid <= s1_adv;
      end
      if (s2_adv || s3_adv) begin
        s3_valid <= s2_adv;
      end
      if (s3_adv || s4_adv) begin
        s4_valid <= s3_adv;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s0_load) begin
      s0 <= s0_in;
    end
    if (s0_adv) begin
      s1 <= s1_in;
    end
    if (s1_adv) begin
      s2 <= s2_in;
    end
    if (s2_adv) begin
      s3 <= s3_in;
    end
    if (s3_adv) begin
      s4 <= s3;
    end
  end

  assign busy = (ar_count != '0) || s0_valid || s1_valid || s2_valid || s3_valid || s4_valid;

endmodule

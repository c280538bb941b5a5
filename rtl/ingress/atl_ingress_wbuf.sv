// Write staging and write data buffer of the request ingress.
// Every AW is checked on arrival and waits here until all of its W beats have
// been taken, so a write never enters the pipeline ahead of its data. Beats of a
// supported write go to free slots of the data buffer, and each staged AW keeps
// the list of its slots. An unsupported write's beats are taken and dropped.
module atl_ingress_wbuf #(
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned DATA_W = atl_pkg::DATA_W,
    parameter int unsigned WBUF_BEATS = 32,
    parameter int unsigned STAGE_DEPTH = 8,
    localparam int unsigned STRB_W = DATA_W / 8,
    localparam int unsigned BUF_W = DATA_W + STRB_W,
    localparam int unsigned SLOT_W = $clog2(WBUF_BEATS),
    localparam int unsigned MAX_BEATS = atl_pkg::MAX_BEATS,
    localparam int unsigned LEN_W = atl_pkg::LEN_W
) (
    input logic clk,
    input logic rst_n,
    input logic port_en,

    // AW and W
    input  logic              aw_valid,
    output logic              aw_ready,
    input  logic [  ID_W-1:0] aw_id,
    input  logic [      63:0] aw_addr,
    input  logic [       7:0] aw_len,
    input  logic [       2:0] aw_size,
    input  logic [       1:0] aw_burst,
    input  logic [       2:0] aw_prot,
    input  logic              w_valid,
    output logic              w_ready,
    input  logic [DATA_W-1:0] w_data,
    input  logic [STRB_W-1:0] w_strb,

    // Head of the staging queue, a write whose data is complete
    output logic                             head_valid,
    input  logic                             head_pop,
    output logic [     ID_W-1:0]             head_id,
    output logic [         63:0]             head_addr,
    output logic [          7:0]             head_len,
    output logic [          2:0]             head_prot,
    output logic                             head_supported,
    output logic [MAX_BEATS-1:0][SLOT_W-1:0] head_slots,

    // Slot release: a whole write from allocation, a whole write from TX, one TX beat
    input logic                             alloc_free_valid,
    input logic [MAX_BEATS-1:0][SLOT_W-1:0] alloc_free_slots,
    input logic [    LEN_W-1:0]             alloc_free_len,
    input logic                             tx_free_valid,
    input logic [MAX_BEATS-1:0][SLOT_W-1:0] tx_free_slots,
    input logic [    LEN_W-1:0]             tx_free_len,
    input logic                             beat_free_valid,
    input logic [   SLOT_W-1:0]             beat_free_slot,

    // Buffer read port for TX, data one cycle after rd_en
    input  logic              rd_en,
    input  logic [SLOT_W-1:0] rd_slot,
    output logic [ BUF_W-1:0] rd_data,

    output logic busy
);

  localparam int unsigned PTR_W = (STAGE_DEPTH > 1) ? $clog2(STAGE_DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(STAGE_DEPTH + 1);

  // Staging queue
  logic [ID_W-1:0] stage_id[STAGE_DEPTH];
  logic [63:0] stage_addr[STAGE_DEPTH];
  logic [7:0] stage_len[STAGE_DEPTH];
  logic [2:0] stage_prot[STAGE_DEPTH];
  logic [MAX_BEATS-1:0][SLOT_W-1:0] stage_slots[STAGE_DEPTH];
  logic [STAGE_DEPTH-1:0] stage_supported;

  logic [PTR_W-1:0] head_ptr;
  logic [PTR_W-1:0] tail_ptr;
  logic [PTR_W-1:0] data_ptr;
  logic [CNT_W-1:0] stage_count;
  logic [CNT_W-1:0] complete_count;
  logic [7:0] w_beat;
  logic [PTR_W-1:0] data_ptr_next;
  logic [CNT_W-1:0] stage_count_next;
  logic [CNT_W-1:0] complete_count_next;

  logic aw_supported;
  logic aw_push;
  logic w_open;
  logic w_supported;
  logic [7:0] w_len;
  logic w_take;
  logic w_store;
  logic w_done;
  logic aw_room_next;
  logic w_open_next;
  logic open_supported_next;
  logic w_room_next;

  // Slot free map
  logic [WBUF_BEATS-1:0] slot_free;
  logic [WBUF_BEATS-1:0] slot_release;
  logic [WBUF_BEATS-1:0] slot_take;
  logic [SLOT_W-1:0] free_slot;
  logic slot_available;
  logic slot_spare;
  logic slot_available_next;

  function automatic logic [WBUF_BEATS-1:0] slot_mask(input logic [MAX_BEATS-1:0][SLOT_W-1:0] slots,
                                                      input logic [LEN_W-1:0] len);
    logic [WBUF_BEATS-1:0] mask;
    mask = '0;
    for (int beat = 0; beat < MAX_BEATS; beat++) begin
      if (beat <= int'(len)) begin
        mask[slots[beat]] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(STAGE_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // AW check and push
  atl_ingress_check u_aw_check (
      .addr     (aw_addr[11:0]),
      .len      (aw_len),
      .size     (aw_size),
      .burst    (aw_burst),
      .supported(aw_supported)
  );

  assign aw_push = aw_valid && aw_ready;

  always_ff @(posedge clk) begin
    if (aw_push) begin
      stage_id[tail_ptr]   <= aw_id;
      stage_addr[tail_ptr] <= aw_addr;
      stage_len[tail_ptr]  <= aw_len;
      stage_prot[tail_ptr] <= aw_prot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_supported <= '0;
    end else if (aw_push) begin
      stage_supported[tail_ptr] <= aw_supported;
    end
  end

  // W beats belong to the oldest AW whose data is not complete, and with no
  // such AW staged to the AW taken in this cycle
  assign w_open      = (stage_count != complete_count);
  assign w_supported = w_open ? stage_supported[data_ptr] : aw_supported;
  assign w_len       = w_open ? stage_len[data_ptr] : aw_len;
  assign w_take      = w_valid && w_ready;
  assign w_store     = w_take && w_supported;
  assign w_done      = w_take && (w_beat == w_len);

  always_ff @(posedge clk) begin
    if (w_store) begin
      stage_slots[data_ptr][w_beat[LEN_W-1:0]] <= free_slot;
    end
  end

  // Pointers and counts
  assign data_ptr_next       = w_done ? next_ptr(data_ptr) : data_ptr;
  assign stage_count_next    = stage_count + CNT_W'(aw_push) - CNT_W'(head_pop);
  assign complete_count_next = complete_count + CNT_W'(w_done) - CNT_W'(head_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ptr       <= '0;
      tail_ptr       <= '0;
      data_ptr       <= '0;
      stage_count    <= '0;
      complete_count <= '0;
      w_beat         <= '0;
    end else begin
      if (aw_push) begin
        tail_ptr <= next_ptr(tail_ptr);
      end
      if (head_pop) begin
        head_ptr <= next_ptr(head_ptr);
      end
      if (w_done) begin
        data_ptr <= data_ptr_next;
      end
      if (aw_push != head_pop) begin
        stage_count <= stage_count_next;
      end
      if (w_done != head_pop) begin
        complete_count <= complete_count_next;
      end
      if (w_take) begin
        w_beat <= w_done ? '0 : w_beat + 1'b1;
      end
    end
  end

  assign head_valid     = (complete_count != '0);
  assign head_id        = stage_id[head_ptr];
  assign head_addr      = stage_addr[head_ptr];
  assign head_len       = stage_len[head_ptr];
  assign head_prot      = stage_prot[head_ptr];
  assign head_supported = stage_supported[head_ptr];
  assign head_slots     = stage_slots[head_ptr];

  // Lowest free slot
  always_comb begin
    free_slot = '0;
    for (int slot = WBUF_BEATS - 1; slot >= 0; slot--) begin
      if (slot_free[slot]) begin
        free_slot = SLOT_W'(slot);
      end
    end
  end

  assign slot_available = |slot_free;
  assign slot_spare     = |(slot_free & (slot_free - 1'b1));

  always_comb begin
    slot_take = '0;
    if (w_store) begin
      slot_take[free_slot] = 1'b1;
    end
    slot_release = '0;
    if (alloc_free_valid) begin
      slot_release |= slot_mask(alloc_free_slots, alloc_free_len);
    end
    if (tx_free_valid) begin
      slot_release |= slot_mask(tx_free_slots, tx_free_len);
    end
    if (beat_free_valid) begin
      slot_release[beat_free_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_free <= '1;
    end else if (w_store || alloc_free_valid || tx_free_valid || beat_free_valid) begin
      slot_free <= (slot_free & ~slot_take) | slot_release;
    end
  end

  // Readies for the next cycle

  // A beat taken now uses the lowest free slot, so a slot is left if a second
  // one was free or one is released in this cycle.
  assign slot_available_next = (w_store ? slot_spare : slot_available) || (|slot_release);

  assign aw_room_next = (stage_count_next != CNT_W'(STAGE_DEPTH));
  assign w_open_next = (stage_count_next != complete_count_next);
  assign open_supported_next = (aw_push && (data_ptr_next == tail_ptr)) ?
      aw_supported : stage_supported[data_ptr_next];

  // With no write open, WREADY rises only for an AW that is waiting now.
  // AWVALID holds until the AW is taken, so it is taken with the beat. A beat
  // that comes with a fresh AW goes in the next cycle.
  always_comb begin
    if (w_open_next) begin
      w_room_next = !open_supported_next || slot_available_next;
    end else begin
      w_room_next = aw_valid && !aw_ready && aw_room_next && (!aw_supported || slot_available_next);
    end
  end

  always_ff @(posedge clk) begin
    aw_ready <= port_en && aw_room_next;
    w_ready  <= port_en && w_room_next;
  end

  // Data buffer, strobes above data
  atl_ram_1r1w #(
      .WORDS(WBUF_BEATS),
      .WIDTH(BUF_W)
  ) u_data (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_slot),
      .rd_data(rd_data),
      .wr_en  (w_store),
      .wr_addr(free_slot),
      .wr_data({w_strb, w_data}),
      .wr_mask({BUF_W{1'b1}})
  );

  assign busy = (stage_count != '0) || !(&slot_free);

endmodule

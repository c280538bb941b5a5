// Order lists of one channel (read or write) with their ready set and return walk.
// Each AXI ID keeps a linked list of tokens in append order, with head and tail in
// flops and next pointers in a RAM. A head that is done sets the ID's ready bit, an
// arbiter moves ready heads (IDs with aborted tokens first) into a short queue, and
// the walk takes a token from there and follows the next pointers while tokens are done.
module atl_rob_list #(
    parameter int unsigned NUM_TOKENS = atl_pkg::NUM_TOKENS,
    parameter int unsigned TOKEN_W = atl_pkg::TOKEN_W,
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned NUM_SRC = 5,
    parameter int unsigned READY_DEPTH = 4,
    parameter int unsigned ID_BANK = 32,
    localparam int unsigned NUM_IDS = 1 << ID_W,
    localparam int unsigned CNT_W = $clog2(NUM_TOKENS + 1),
    localparam int unsigned NUM_BANKS = (NUM_IDS + ID_BANK - 1) / ID_BANK,
    localparam int unsigned QCNT_W = $clog2(READY_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic               append_valid,
    input  logic [TOKEN_W-1:0] append_token,
    input  logic [   ID_W-1:0] append_id,
    output logic               append_head,

    input logic [NUM_IDS-1:0] ready_set,

    input logic [NUM_SRC-1:0]           prio_valid,
    input logic [NUM_SRC-1:0][ID_W-1:0] prio_id,

    output logic               cand_valid,
    output logic [TOKEN_W-1:0] cand_token,
    output logic [   ID_W-1:0] cand_id,
    output logic               cand_popped,
    input  logic               cand_done,
    input  logic               cand_prio,
    input  logic               engine_ready,
    output logic               take,
    output logic               stop,

    output logic ready_push,
    output logic list_busy
);

  // Per-ID state
  logic [NUM_IDS-1:0] live_q;
  logic [NUM_IDS-1:0] ready_q;
  logic [TOKEN_W-1:0] head_q[NUM_IDS];
  logic [TOKEN_W-1:0] tail_q[NUM_IDS];
  logic [CNT_W-1:0] prio_cnt_q[NUM_IDS];
  logic [NUM_IDS-1:0] prio_nz;

  // Walk and next-pointer RAM
  logic cand_tail;
  logic may_continue;
  logic prio_wait;
  logic load_walk;
  logic load_pop;
  logic cand_free;
  logic next_rd_en;
  logic [TOKEN_W-1:0] next_rd_addr;
  logic [TOKEN_W-1:0] next_rd_data;
  logic next_wr_en;
  logic [TOKEN_W-1:0] next_wr_addr;
  logic [TOKEN_W-1:0] held_addr;
  logic fwd_valid_q;
  logic [TOKEN_W-1:0] fwd_q;
  logic [TOKEN_W-1:0] walk_next;

  // Arbiter and ready queue
  logic [NUM_IDS-1:0] prio_ready;
  logic [NUM_IDS-1:0] pick_vec;
  logic [NUM_IDS-1:0] pick_upper;
  logic any_prio;
  logic pick;
  logic [ID_W-1:0] pick_id;
  logic [ID_W-1:0] rr_q;
  logic pick_valid_q;
  logic [ID_W-1:0] pick_id_q;
  logic pick_prio_q;
  logic [QCNT_W-1:0] queue_count;
  logic [QCNT_W-1:0] queue_prio_q;
  logic queue_valid;
  logic queue_prio;
  logic [TOKEN_W-1:0] queue_token;
  logic [ID_W-1:0] queue_id;

  // Append
  logic append_empty;
  logic empty_by_take;

  function automatic logic [ID_W-1:0] first_set(input logic [NUM_IDS-1:0] vec);
    first_set = '0;
    for (int i = NUM_IDS - 1; i >= 0; i--) begin
      if (vec[i]) begin
        first_set = ID_W'(i);
      end
    end
  endfunction

  always_comb begin
    for (int i = 0; i < NUM_IDS; i++) begin
      prio_nz[i] = (prio_cnt_q[i] != '0);
    end
  end

  // Walk decision
  assign cand_tail = (tail_q[cand_id] == cand_token);
  assign prio_wait = any_prio | (pick_valid_q & pick_prio_q) | (queue_prio_q != '0);
  assign may_continue = cand_popped | prio_nz[cand_id] | !prio_wait;
  assign take = cand_valid & cand_done & may_continue & engine_ready;
  assign stop = cand_valid & !cand_popped & !(cand_done & may_continue);

  assign cand_free = !cand_valid | take | stop;
  assign load_walk = take & !cand_tail;
  assign load_pop = cand_free & !load_walk & queue_valid;

  // The RAM output goes straight back to its own read address, and the token it
  // names is checked for done one cycle later from the cand register. A write to
  // the word we hold is captured, because the RAM returns old data.
  assign walk_next = fwd_valid_q ? fwd_q : next_rd_data;
  assign next_rd_en = load_walk | load_pop;
  assign next_rd_addr = load_walk ? walk_next : queue_token;
  assign held_addr = next_rd_en ? next_rd_addr : cand_token;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid  <= 1'b0;
      cand_token  <= '0;
      cand_id     <= '0;
      cand_popped <= 1'b0;
    end else begin
      if (cand_free) begin
        cand_valid <= next_rd_en;
      end
      if (next_rd_en) begin
        cand_token  <= next_rd_addr;
        cand_popped <= load_pop;
      end
      if (load_pop) begin
        cand_id <= queue_id;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_valid_q <= 1'b0;
    end else if (next_wr_en && next_wr_addr == held_addr) begin
      fwd_valid_q <= 1'b1;
    end else if (next_rd_en) begin
      fwd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (next_wr_en && next_wr_addr == held_addr) begin
      fwd_q <= append_token;
    end
  end

  atl_ram_1r1w #(
      .WORDS(NUM_TOKENS),
      .WIDTH(TOKEN_W)
  ) u_next (
      .clk    (clk),
      .rd_en  (next_rd_en),
      .rd_addr(next_rd_addr),
      .rd_data(next_rd_data),
      .wr_en  (next_wr_en),
      .wr_addr(next_wr_addr),
      .wr_data(append_token),
      .wr_mask({TOKEN_W{1'b1}})
  );

  // Append at the tail
  assign empty_by_take = take & cand_tail & (cand_id == append_id);
  assign append_empty = !live_q[append_id] | empty_by_take;
  assign append_head = append_valid & append_empty;
  assign next_wr_en = append_valid & !append_empty;
  assign next_wr_addr = tail_q[append_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      if (take && cand_tail && !(append_valid && cand_id == append_id)) begin
        live_q[cand_id] <= 1'b0;
      end
      if (append_valid) begin
        live_q[append_id] <= 1'b1;
      end
    end
  end

  // Ready set, IDs with aborted tokens first
  assign prio_ready = ready_q & prio_nz;
  assign any_prio   = |prio_ready;
  assign pick_vec   = any_prio ? prio_ready : ready_q;

  always_comb begin
    for (int i = 0; i < NUM_IDS; i++) begin
      pick_upper[i] = pick_vec[i] & (ID_W'(i) >= rr_q);
    end
  end

  assign pick_id = (|pick_upper) ? first_set(pick_upper) : first_set(pick_vec);
  assign pick = (|pick_vec) && (32'(queue_count) + 32'(pick_valid_q) < READY_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else if (pick || (|ready_set)) begin
      ready_q <= (ready_q & ~(NUM_IDS'(pick) << pick_id)) | ready_set;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_prio_q  <= 1'b0;
      pick_id_q    <= '0;
      rr_q         <= '0;
    end else begin
      if (pick || pick_valid_q) begin
        pick_valid_q <= pick;
      end
      if (pick) begin
        pick_id_q   <= pick_id;
        pick_prio_q <= any_prio;
        rr_q        <= pick_id + 1'b1;
      end
    end
  end

  // The arbiter picks only when the queue has room, so in_ready is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  atl_fifo #(
      .DEPTH(READY_DEPTH),
      .WIDTH(1 + TOKEN_W + ID_W)
  ) u_ready (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pick_valid_q),
      .in_ready (),
      .in_data  ({pick_prio_q, head_q[pick_id_q], pick_id_q}),
      .out_valid(queue_valid),
      .out_ready(load_pop),
      .out_data ({queue_prio, queue_token, queue_id}),
      .count    (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_prio_q <= '0;
    end else if ((pick_valid_q && pick_prio_q) != (load_pop && queue_prio)) begin
      queue_prio_q <= (pick_valid_q && pick_prio_q) ? queue_prio_q + 1'b1 : queue_prio_q - 1'b1;
    end
  end

  assign ready_push = pick_valid_q;

  // Head, tail and priority counts in gated banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    localparam int unsigned FIRST = bank * ID_BANK;
    localparam int unsigned LAST = ((bank + 1) * ID_BANK < NUM_IDS) ?
        (bank + 1) * ID_BANK : NUM_IDS;

    logic [LAST-FIRST-1:0] head_en;
    logic [LAST-FIRST-1:0] head_from_append;
    logic [LAST-FIRST-1:0] tail_en;
    logic [LAST-FIRST-1:0] cnt_en;
    logic [CNT_W-1:0] cnt_d[LAST-FIRST];
    logic bank_en;
    logic bank_clk;

    always_comb begin
      for (int i = 0; i < LAST - FIRST; i++) begin
        logic [CNT_W-1:0] inc;
        logic dec;
        inc = '0;
        for (int s = 0; s < NUM_SRC; s++) begin
          inc = inc + CNT_W'(prio_valid[s] && prio_id[s] == ID_W'(FIRST + i));
        end
        dec = take && cand_prio && cand_id == ID_W'(FIRST + i);
        cnt_en[i] = (inc != '0) || dec;
        cnt_d[i] = prio_cnt_q[FIRST+i] + inc - CNT_W'(dec);
        tail_en[i] = append_valid && append_id == ID_W'(FIRST + i);
        head_from_append[i] = append_head && append_id == ID_W'(FIRST + i);
        head_en[i] = head_from_append[i] || (stop && cand_id == ID_W'(FIRST + i));
      end
    end

    assign bank_en = (|head_en) | (|tail_en) | (|cnt_en) | !rst_n;

    atl_clock_gate u_cg (
        .clk      (clk),
        .en       (bank_en),
        .test_en  (1'b0),
        .clk_gated(bank_clk)
    );

    logic [TOKEN_W-1:0] head_bank[LAST-FIRST];
    logic [TOKEN_W-1:0] tail_bank[LAST-FIRST];
    logic [  CNT_W-1:0] cnt_bank [LAST-FIRST];

    always_ff @(posedge bank_clk) begin
      for (int i = 0; i < LAST - FIRST; i++) begin
        if (!rst_n) begin
          cnt_bank[i] <= '0;
        end else if (cnt_en[i]) begin
          cnt_bank[i] <= cnt_d[i];
        end
        if (tail_en[i]) begin
          tail_bank[i] <= append_token;
        end
        if (head_en[i]) begin
          head_bank[i] <= head_from_append[i] ? append_token : cand_token;
        end
      end
    end

    for (genvar i = 0; i < LAST - FIRST; i++) begin : g_id
      assign head_q[FIRST+i] = head_bank[i];
      assign tail_q[FIRST+i] = tail_bank[i];
      assign prio_cnt_q[FIRST+i] = cnt_bank[i];
    end
  end

  assign list_busy = (|live_q) | (|ready_q) | pick_valid_q | queue_valid | cand_valid;

endmodule

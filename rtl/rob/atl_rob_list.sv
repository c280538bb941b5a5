// Order lists of one channel (read or write) with their ready set and return walk.
// Each AXI ID keeps a linked list of tokens in append order, with head and tail in
// flops and next pointers in a RAM. A head that is done sets the ID's ready bit, a
// round-robin arbiter moves ready heads (IDs with aborted tokens first) into a short
// queue, and the walk takes a token from there and follows the next pointers while
// tokens are done. While the queue holds a token, the walk parks the next token of
// its list for a cycle instead of loading it, so a successor that is not done yet
// never costs a return cycle.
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
    localparam int unsigned QCNT_W = $clog2(READY_DEPTH + 1),
    localparam int unsigned GROUP_W = ID_W / 2,
    localparam int unsigned MEMBER_W = ID_W - GROUP_W,
    localparam int unsigned NUM_GROUPS = 1 << GROUP_W,
    localparam int unsigned GROUP = 1 << MEMBER_W
) (
    input logic clk,
    input logic rst_n,

    input  logic               append_valid,
    input  logic [TOKEN_W-1:0] append_token,
    input  logic [   ID_W-1:0] append_id,
    output logic               append_head,

    input logic [NUM_IDS-1:0] ready_set,
    input logic               stop_ready,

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

    output logic               park_valid,
    output logic [TOKEN_W-1:0] park_token,
    input  logic               park_done,

    output logic               stop,
    output logic [TOKEN_W-1:0] stop_token,

    output logic ready_push,
    output logic list_busy
);

  // Per-ID state
  logic [NUM_IDS-1:0] live_q;
  logic [NUM_IDS-1:0] ready_q;
  logic [TOKEN_W-1:0] head_q[NUM_IDS];
  logic [TOKEN_W-1:0] tail_q[NUM_IDS];
  logic [CNT_W-1:0] prio_cnt_q[NUM_IDS];
  logic [NUM_IDS-1:0] prio_nz_q;
  logic [NUM_IDS-1:0] prio_hit;

  // Walk and next-pointer RAM
  logic cand_tail;
  logic cand_sure;
  logic cand_stop;
  logic may_continue;
  logic prio_wait;
  logic successor;
  logic load_walk;
  logic load_pop;
  logic load_park;
  logic cand_free;
  logic [ID_W-1:0] park_id;
  logic [ID_W-1:0] stop_id;
  logic park_ready;
  logic park_next;
  logic park_stop;
  logic [TOKEN_W-1:0] other_token;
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
  logic [NUM_IDS-1:0] ready_d;
  logic [NUM_IDS-1:0] ready_early;
  logic [NUM_IDS-1:0] prio_early;
  logic [NUM_IDS-1:0] stop_onehot;
  logic [NUM_IDS-1:0] cand_onehot;
  logic [NUM_IDS-1:0] pick_clear;
  logic cand_clear;
  logic [NUM_GROUPS-1:0] ready_any_q;
  logic [NUM_GROUPS-1:0] prio_any_q;
  logic [NUM_GROUPS-1:0] ready_any_d;
  logic [NUM_GROUPS-1:0] prio_any_d;
  logic [NUM_GROUPS-1:0][GROUP-1:0] ready_slice;
  logic [NUM_GROUPS-1:0][GROUP-1:0] prio_slice;
  logic [NUM_GROUPS-1:0][MEMBER_W-1:0] ready_first;
  logic [NUM_GROUPS-1:0][MEMBER_W-1:0] prio_first;
  logic [NUM_GROUPS-1:0] group_vec;
  logic [NUM_GROUPS-1:0] group_upper;
  logic [GROUP-1:0] member_upper;
  logic [GROUP-1:0] rr_slice;
  logic rr_hit;
  logic [GROUP_W-1:0] rr_group;
  logic [MEMBER_W-1:0] rr_member;
  logic [GROUP_W-1:0] pick_group;
  logic [MEMBER_W-1:0] pick_member;
  logic prio_change;
  logic ready_change;
  logic ready_en;
  logic ready_clk;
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
  logic live_en;
  logic live_clk;

  function automatic logic [MEMBER_W-1:0] first_member(input logic [GROUP-1:0] vec);
    first_member = '0;
    for (int i = GROUP - 1; i >= 0; i--) begin
      if (vec[i]) begin
        first_member = MEMBER_W'(i);
      end
    end
  endfunction

  function automatic logic [GROUP_W-1:0] first_group(input logic [NUM_GROUPS-1:0] vec);
    first_group = '0;
    for (int i = NUM_GROUPS - 1; i >= 0; i--) begin
      if (vec[i]) begin
        first_group = GROUP_W'(i);
      end
    end
  endfunction

  if (ID_W < 2 || (1 << $clog2(ID_BANK)) != ID_BANK) begin : g_param_check
    $error("atl_rob_list needs ID_W of 2 or more and ID_BANK a power of two");
  end

  // Walk decision
  //
  // A popped or parked candidate is known done when it is loaded and is always
  // taken (cand_sure). Only a candidate loaded by the walk itself can stop.
  assign cand_tail = (tail_q[cand_id] == cand_token);
  assign prio_wait = any_prio | (pick_valid_q & pick_prio_q) | (queue_prio_q != '0);
  assign may_continue = cand_sure | prio_nz_q[cand_id] | !prio_wait;
  assign take = cand_valid & cand_done & may_continue & engine_ready;
  assign cand_stop = cand_valid & !cand_sure & !(cand_done & may_continue);
  assign cand_free = !cand_valid | take | cand_stop;

  // Next candidate: a done parked token, else the walk while the queue is empty,
  // else the queue. The walk's next token is parked whenever it is not loaded.
  assign park_ready = park_valid & park_done & (prio_nz_q[park_id] | !prio_wait);
  assign successor = take & !cand_tail;
  assign load_park = cand_free & park_ready;
  assign load_walk = successor & !park_ready & !queue_valid;
  assign load_pop = cand_free & !park_ready & queue_valid;
  assign park_next = successor & !load_walk;
  assign park_stop = park_valid & !load_park;

  // A parked token that is not loaded leaves as a stop in the same way as a walk
  // candidate. The two never stop in one cycle, because a token is parked only
  // when a popped or parked one is loaded.
  assign stop = cand_stop | park_stop;
  assign stop_token = park_valid ? park_token : cand_token;
  assign stop_id = park_valid ? park_id : cand_id;

  // The RAM output goes straight back to its own read address, and the token it
  // names is checked for done one cycle later from the cand register. A write to
  // the word we hold is captured, because the RAM returns old data.
  assign walk_next = fwd_valid_q ? fwd_q : next_rd_data;
  assign other_token = park_ready ? park_token : queue_token;
  assign next_rd_en = load_walk | load_pop | load_park;
  assign next_rd_addr = load_walk ? walk_next : other_token;
  assign held_addr = next_rd_en ? next_rd_addr : cand_token;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid  <= 1'b0;
      cand_token  <= '0;
      cand_id     <= '0;
      cand_popped <= 1'b0;
      cand_sure   <= 1'b0;
    end else begin
      if (cand_free) begin
        cand_valid <= next_rd_en;
      end
      if (next_rd_en) begin
        cand_token  <= next_rd_addr;
        cand_popped <= load_pop;
        cand_sure   <= load_pop | load_park;
      end
      if (load_pop) begin
        cand_id <= queue_id;
      end else if (load_park) begin
        cand_id <= park_id;
      end
    end
  end

  // Parked next token, held for one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_valid <= 1'b0;
    end else if (park_next || park_valid) begin
      park_valid <= park_next;
    end
  end

  always_ff @(posedge clk) begin
    if (park_next) begin
      park_token <= walk_next;
      park_id    <= cand_id;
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

  // Live flags keep a plain gate, as appends set them and takes clear them
  assign live_en = append_valid | (take & cand_tail) | !rst_n;

  atl_clock_gate u_live_cg (
      .clk      (clk),
      .en       (live_en),
      .test_en  (1'b0),
      .clk_gated(live_clk)
  );

  always_ff @(posedge live_clk) begin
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
  //
  // The round-robin pick works in two levels to fit one cycle. Every group of GROUP
  // IDs keeps its any-ready and any-aborted flags in flops, written from the next
  // ready set, and the first member of each group is found in parallel, so the pick
  // searches only the group flags and then muxes a member.
  assign rr_group  = rr_q[ID_W-1:MEMBER_W];
  assign rr_member = rr_q[MEMBER_W-1:0];
  assign any_prio  = |prio_any_q;
  assign group_vec = any_prio ? prio_any_q : ready_any_q;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ready_slice[g] = ready_q[g*GROUP+:GROUP];
      prio_slice[g]  = ready_q[g*GROUP+:GROUP] & prio_nz_q[g*GROUP+:GROUP];
      ready_first[g] = first_member(ready_slice[g]);
      prio_first[g]  = first_member(prio_slice[g]);
      group_upper[g] = group_vec[g] & (GROUP_W'(g) > rr_group);
    end
    for (int m = 0; m < GROUP; m++) begin
      member_upper[m] = (MEMBER_W'(m) >= rr_member);
    end
  end

  assign rr_slice = (any_prio ? prio_slice[rr_group] : ready_slice[rr_group]) & member_upper;
  assign rr_hit   = |rr_slice;

  always_comb begin
    if (rr_hit) begin
      pick_group  = rr_group;
      pick_member = first_member(rr_slice);
    end else begin
      pick_group  = (|group_upper) ? first_group(group_upper) : first_group(group_vec);
      pick_member = any_prio ? prio_first[pick_group] : ready_first[pick_group];
    end
  end

  assign pick_id     = {pick_group, pick_member};
  assign pick        = (|group_vec) && (32'(queue_count) + 32'(pick_valid_q) < READY_DEPTH);

  // Next ready set and group flags
  //
  // We build each group flag from the early bits of its IDs and let stop_ready and
  // cand_clear select at the end, because both come late from the done flags of the
  // candidate and the parked token.
  assign pick_clear  = NUM_IDS'(pick) << pick_id;
  assign ready_early = (ready_q & ~pick_clear) | ready_set;
  assign stop_onehot = NUM_IDS'(1) << stop_id;
  assign cand_onehot = NUM_IDS'(1) << cand_id;
  assign ready_d     = ready_early | (stop_ready ? stop_onehot : '0);
  assign prio_early  = prio_nz_q | prio_hit;
  assign prio_change = (|prio_valid) | (take & cand_prio);
  assign cand_clear  = take & cand_prio & (prio_cnt_q[cand_id] == CNT_W'(1));

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [GROUP-1:0] ready_group;
      logic [GROUP-1:0] stop_group;
      logic [GROUP-1:0] cand_group;
      logic [GROUP-1:0] prio_group;
      logic [GROUP-1:0] hit_group;
      logic [GROUP-1:0] held_group;

      ready_group = ready_early[g*GROUP+:GROUP];
      stop_group = stop_onehot[g*GROUP+:GROUP];
      cand_group = cand_onehot[g*GROUP+:GROUP];
      prio_group = prio_early[g*GROUP+:GROUP];
      hit_group = prio_hit[g*GROUP+:GROUP];
      held_group = prio_nz_q[g*GROUP+:GROUP];

      ready_any_d[g] = (|ready_group) | (stop_ready & (|stop_group));
      prio_any_d[g] = (|(ready_group & prio_group & ~cand_group)) |
          (|(ready_group & cand_group & hit_group)) |
          ((|(ready_group & cand_group & held_group)) & !cand_clear) |
          (stop_ready & ((|(stop_group & prio_group & ~cand_group)) |
                         (|(stop_group & cand_group & hit_group)) |
                         ((|(stop_group & cand_group & held_group)) & !cand_clear)));
    end
  end

  assign ready_change = pick | (|ready_set) | stop_ready;
  assign ready_en = ready_change | prio_change | !rst_n;

  atl_clock_gate u_ready_cg (
      .clk      (clk),
      .en       (ready_en),
      .test_en  (1'b0),
      .clk_gated(ready_clk)
  );

  always_ff @(posedge ready_clk) begin
    if (!rst_n) begin
      ready_q <= '0;
      ready_any_q <= '0;
    end else if (ready_change) begin
      ready_q <= ready_d;
      ready_any_q <= ready_any_d;
    end
  end

  always_ff @(posedge ready_clk) begin
    if (!rst_n) begin
      prio_any_q <= '0;
    end else if (ready_change || prio_change) begin
      prio_any_q <= prio_any_d;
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
    logic [LAST-FIRST-1:0] nz_d;
    logic [LAST-FIRST-1:0] hit;
    logic bank_en;
    logic bank_clk;

    function automatic logic in_bank(input logic [ID_W-1:0] id);
      in_bank = ((32'(id) >> $clog2(ID_BANK)) == bank);
    endfunction

    always_comb begin
      for (int i = 0; i < LAST - FIRST; i++) begin
        logic [CNT_W-1:0] inc;
        logic inc_any;
        logic dec;
        inc = '0;
        inc_any = 1'b0;
        for (int s = 0; s < NUM_SRC; s++) begin
          inc = inc + CNT_W'(prio_valid[s] && prio_id[s] == ID_W'(FIRST + i));
          inc_any = inc_any | (prio_valid[s] && prio_id[s] == ID_W'(FIRST + i));
        end
        dec = take && cand_prio && cand_id == ID_W'(FIRST + i);
        hit[i] = inc_any;
        cnt_en[i] = inc_any || dec;
        cnt_d[i] = prio_cnt_q[FIRST+i] + inc - CNT_W'(dec);
        nz_d[i] = inc_any || (prio_nz_q[FIRST+i] && !(dec && prio_cnt_q[FIRST+i] == CNT_W'(1)));
        tail_en[i] = append_valid && append_id == ID_W'(FIRST + i);
        head_from_append[i] = append_head && append_id == ID_W'(FIRST + i);
        head_en[i] = head_from_append[i] || (stop && stop_id == ID_W'(FIRST + i));
      end
    end

    // One gate serves head, tail and count, as appends, stops and priority events write them.
    // It opens for any event on an ID of the bank, which is a superset of
    // the flop enables and compares only the bank number, to keep the gate's
    // enable off the per-ID decode.
    always_comb begin
      bank_en = !rst_n;
      bank_en = bank_en | (append_valid && in_bank(append_id));
      bank_en = bank_en | (stop && in_bank(stop_id));
      bank_en = bank_en | (take && cand_prio && in_bank(cand_id));
      for (int s = 0; s < NUM_SRC; s++) begin
        bank_en = bank_en | (prio_valid[s] && in_bank(prio_id[s]));
      end
    end

    atl_clock_gate u_cg (
        .clk      (clk),
        .en       (bank_en),
        .test_en  (1'b0),
        .clk_gated(bank_clk)
    );

    logic [TOKEN_W-1:0] head_bank[LAST-FIRST];
    logic [TOKEN_W-1:0] tail_bank[LAST-FIRST];
    logic [CNT_W-1:0] cnt_bank[LAST-FIRST];
    logic [LAST-FIRST-1:0] nz_bank;

    always_ff @(posedge bank_clk) begin
      for (int i = 0; i < LAST - FIRST; i++) begin
        if (!rst_n) begin
          cnt_bank[i] <= '0;
          nz_bank[i]  <= 1'b0;
        end else if (cnt_en[i]) begin
          cnt_bank[i] <= cnt_d[i];
          nz_bank[i]  <= nz_d[i];
        end
        if (tail_en[i]) begin
          tail_bank[i] <= append_token;
        end
        if (head_en[i]) begin
          head_bank[i] <= head_from_append[i] ? append_token : stop_token;
        end
      end
    end

    for (genvar i = 0; i < LAST - FIRST; i++) begin : g_id
      assign head_q[FIRST+i] = head_bank[i];
      assign tail_q[FIRST+i] = tail_bank[i];
      assign prio_cnt_q[FIRST+i] = cnt_bank[i];
      assign prio_nz_q[FIRST+i] = nz_bank[i];
      assign prio_hit[FIRST+i] = hit[i];
    end
  end

  assign list_busy = (|live_q) | (|ready_q) | pick_valid_q | queue_valid | cand_valid | park_valid;

endmodule

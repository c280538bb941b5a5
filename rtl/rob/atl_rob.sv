// Reorder buffer: returns completed reads and writes on AXI R and B in per-ID order.
// Every request appends its token to its ID's list, and completions from the matcher,
// the abort lanes and ingress mark tokens done in flops. A token becomes ready when it
// is done at the head of its list, which we decide in one place below, and the read
// and write walks then stream it and the done tokens behind it at one per cycle.
module atl_rob #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned DATA_W = atl_pkg::DATA_W,
    parameter int unsigned NUM_SLOTS = atl_pkg::NUM_SLOTS,
    parameter int unsigned TOKEN_BANK = 64,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned TOKEN_W = TAG_W + 1,
    localparam int unsigned NUM_LOCAL = NUM_TAGS / 8,
    localparam int unsigned LOCAL_W = (NUM_LOCAL > 1) ? $clog2(NUM_LOCAL) : 1,
    localparam int unsigned NUM_TOKENS = NUM_TAGS + NUM_LOCAL,
    localparam int unsigned NUM_IDS = 1 << ID_W
) (
    input logic clk,
    input logic rst_n,
    input logic port_en,

    atl_rob_alloc_if.rob alloc,
    atl_rob_data_if.rob  rdata,
    atl_cpl_if.rob       cpl_match,
    atl_cpl_if.rob       cpl_lane0,
    atl_cpl_if.rob       cpl_lane1,
    atl_cpl_if.rob       cpl_tx_abort,
    atl_cpl_if.rob       cpl_local,
    atl_ret_if.rob       ret,
    atl_axi_if.slave_rsp axi,
    atl_pwr_if.rob       pwr
);

  localparam int unsigned NUM_CPL = 5;
  localparam int unsigned CPL_MATCH = 0;
  localparam int unsigned CPL_LANE0 = 1;
  localparam int unsigned CPL_LANE1 = 2;
  localparam int unsigned CPL_TX_ABORT = 3;
  localparam int unsigned CPL_LOCAL = 4;
  localparam int unsigned CH_RD = 0;
  localparam int unsigned CH_WR = 1;
  localparam int unsigned NUM_TOKEN_BANKS = (NUM_TOKENS + TOKEN_BANK - 1) / TOKEN_BANK;
  localparam int unsigned BEAT_CNT_W = 8;
  localparam int unsigned RELEASE_DELAY = 2;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned FREE_CNT_W = $clog2(NUM_SLOTS + 3);
  localparam int unsigned LOCAL_CODE_W = 3;

  // The abort lanes and the TX abort lane return their tokens with priority, the
  // matcher and ingress never do
  localparam logic [NUM_CPL-1:0] CPL_PRIORITY = (NUM_CPL'(1) << CPL_LANE0) |
      (NUM_CPL'(1) << CPL_LANE1) | (NUM_CPL'(1) << CPL_TX_ABORT);

  typedef struct packed {
    logic [ID_W-1:0]           id;
    logic                      write;
    logic                      reserve;
    logic [atl_pkg::LEN_W-1:0] len;
  } token_attr_t;

  if ((1 << TAG_W) != NUM_TAGS || NUM_LOCAL < 1) begin : g_param_check
    $error("atl_rob needs NUM_TAGS a power of two and 8 or more");
  end

  // A single local token has index 0 whatever its low token bit says
  function automatic logic [LOCAL_W-1:0] local_entry(input logic [LOCAL_W-1:0] index);
    local_entry = (NUM_LOCAL > 1) ? index : '0;
  endfunction

  // Append stage
  logic app_valid_q;
  logic [TOKEN_W-1:0] app_token_q;
  logic [ID_W-1:0] app_id_q;
  logic app_write_q;
  logic [atl_pkg::LEN_W-1:0] app_len_q;
  logic [BEAT_CNT_W-1:0] app_axi_len_q;
  logic app_reserve_q;

  // Completion stage
  logic [NUM_CPL-1:0] cpl_in_valid;
  logic [NUM_CPL-1:0][TOKEN_W-1:0] cpl_in_token;
  atl_pkg::err_code_e cpl_in_code[NUM_CPL];
  logic [NUM_CPL-1:0] cpl_early_valid_q;
  logic [NUM_CPL-1:0] cpl_valid_q;
  logic [NUM_CPL-1:0][TOKEN_W-1:0] cpl_token_q;
  atl_pkg::err_code_e cpl_code_q[NUM_CPL];
  logic [NUM_CPL-1:0] cpl_write;
  logic [NUM_CPL-1:0][ID_W-1:0] cpl_id;
  logic [NUM_CPL-1:0] cpl_head;

  // Completion flops, narrowed to the bits each source can set
  logic [CPL_TX_ABORT:0][TAG_W-1:0] link_early_tag_q;
  logic [CPL_TX_ABORT:0][TAG_W-1:0] link_tag_q;
  atl_pkg::err_code_e link_early_code_q[CPL_TX_ABORT];
  atl_pkg::err_code_e link_code_q[CPL_TX_ABORT];
  logic [LOCAL_W-1:0] local_early_index_q;
  logic [LOCAL_W-1:0] local_index_q;
  logic [LOCAL_CODE_W-1:0] local_early_code_q;
  logic [LOCAL_CODE_W-1:0] local_code_q;

  // Per-token state
  logic [NUM_TOKENS-1:0] done_q;
  logic [NUM_TOKENS-1:0] at_head_q;
  logic [NUM_TOKENS-1:0] done_set;
  logic [NUM_TOKENS-1:0] done_clr;
  logic [NUM_TOKENS-1:0] head_set;
  logic [NUM_TOKENS-1:0] head_clr;
  logic [NUM_TOKENS-1:0][atl_pkg::ERR_W-1:0] code_q;
  logic [NUM_TAGS-1:0] prio_q;
  logic [BEAT_CNT_W-1:0] local_len_q[NUM_LOCAL];

  // Token state split into the tag part and the local part. A link tag reads the
  // tag part by its tag and a local token reads the local part by its index, so no
  // read can pass the end of an array.
  token_attr_t [NUM_TAGS-1:0] tag_attr;
  logic [NUM_TAGS-1:0] tag_done;
  logic [NUM_TAGS-1:0] tag_at_head;
  logic [NUM_TAGS-1:0][atl_pkg::ERR_W-1:0] tag_code;
  token_attr_t [NUM_LOCAL-1:0] local_attr;
  logic [NUM_LOCAL-1:0] local_done;
  logic [NUM_LOCAL-1:0] local_at_head;
  logic [NUM_LOCAL-1:0][atl_pkg::ERR_W-1:0] local_code;

  // Lists and walks, one per channel
  logic [1:0] list_append;
  logic [1:0] append_head;
  logic [1:0][NUM_IDS-1:0] ready_set;
  logic [1:0][NUM_CPL-1:0] prio_valid;
  logic [1:0] cand_valid;
  logic [1:0][TOKEN_W-1:0] cand_token;
  logic [1:0][ID_W-1:0] cand_id;
  logic [1:0] cand_local;
  logic [1:0][TAG_W-1:0] cand_tag;
  logic [1:0][LOCAL_W-1:0] cand_index;
  logic [1:0] cand_done;
  logic [1:0] cand_prio;
  atl_pkg::err_code_e cand_code[2];
  logic [1:0] engine_ready;
  logic [1:0] take;
  logic [1:0] park_valid;
  logic [1:0][TOKEN_W-1:0] park_token;
  logic [1:0] park_done;
  logic [1:0] park_local;
  logic [1:0] stop;
  logic [1:0][TOKEN_W-1:0] stop_token;
  logic [1:0] stop_done;
  logic [1:0] stop_hit;
  logic [1:0] stop_ready;
  logic [1:0] list_busy;

  // Seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] cand_popped;
  logic [1:0] ready_push;
  logic slot_avail;
  logic slot_push;
  logic [FREE_CNT_W-1:0] slot_queued;
  logic [SLOT_W:0] slot_init;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read take attributes
  logic rd_take_link;
  logic [BEAT_CNT_W-1:0] rd_take_len;
  logic rd_take_reserve;

  // AXI outputs and returns
  logic r_valid;
  logic r_ready;
  logic r_last;
  logic [ID_W-1:0] r_id;
  logic [DATA_W-1:0] r_data;
  logic [1:0] r_resp;
  logic [atl_pkg::ERR_W-1:0] r_user;
  logic b_valid;
  logic b_ready;
  logic [ID_W-1:0] b_id;
  logic [1:0] b_resp;
  logic [atl_pkg::ERR_W-1:0] b_user;
  logic r_done_valid;
  logic [TOKEN_W-1:0] r_done_token;
  logic b_done_valid;
  logic [TOKEN_W-1:0] b_done_token;
  logic r_release;
  logic r_link;
  logic b_link;
  logic r_pend_q;
  logic [TAG_W-1:0] r_pend_tag_q;
  logic b_pend_q;
  logic [TAG_W-1:0] b_pend_tag_q;
  logic r_pend_next;
  logic b_pend_next;
  logic r_ret_valid;
  logic [TAG_W-1:0] r_ret_tag;
  logic b_ret_valid;
  logic [TAG_W-1:0] b_ret_tag;
  logic grant_r;
  logic grant_b;
  logic turn_b_q;
  logic ret_valid_q;
  logic [TAG_W-1:0] ret_tag_q;

  // Credit returns, activity
  logic r_done_local;
  logic b_done_local;
  logic [RELEASE_DELAY-1:0] release_q;
  logic [1:0] local_return_valid_q;
  logic [1:0][LOCAL_W-1:0] local_return_index_q;
  logic [TOKEN_W:0] inflight_q;

  // Append stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      app_valid_q <= 1'b0;
    end else if (alloc.append_valid || app_valid_q) begin
      app_valid_q <= alloc.append_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc.append_valid) begin
      app_token_q   <= alloc.append_token;
      app_id_q      <= alloc.append_id;
      app_write_q   <= alloc.append_write;
      app_len_q     <= alloc.append_len;
      app_axi_len_q <= alloc.append_axi_len;
      app_reserve_q <= alloc.append_reserve;
    end
  end

  // Completion stage
  assign cpl_in_valid[CPL_MATCH] = cpl_match.valid;
  assign cpl_in_token[CPL_MATCH] = cpl_match.token;
  assign cpl_in_code[CPL_MATCH] = cpl_match.code;
  assign cpl_in_valid[CPL_LANE0] = cpl_lane0.valid;
  assign cpl_in_token[CPL_LANE0] = cpl_lane0.token;
  assign cpl_in_code[CPL_LANE0] = cpl_lane0.code;
  assign cpl_in_valid[CPL_LANE1] = cpl_lane1.valid;
  assign cpl_in_token[CPL_LANE1] = cpl_lane1.token;
  assign cpl_in_code[CPL_LANE1] = cpl_lane1.code;
  assign cpl_in_valid[CPL_TX_ABORT] = cpl_tx_abort.valid;
  assign cpl_in_token[CPL_TX_ABORT] = cpl_tx_abort.token;
  assign cpl_in_code[CPL_TX_ABORT] = cpl_tx_abort.code;
  assign cpl_in_valid[CPL_LOCAL] = cpl_local.valid;
  assign cpl_in_token[CPL_LOCAL] = cpl_local.token;
  assign cpl_in_code[CPL_LOCAL] = cpl_local.code;

  // Completions pass two registers against the append's one, so a local completion
  // in the cycle of its append finds the token's list entry and attributes written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_early_valid_q <= '0;
      cpl_valid_q <= '0;
    end else begin
      if ((|cpl_in_valid) || (|cpl_early_valid_q)) begin
        cpl_early_valid_q <= cpl_in_valid;
      end
      if ((|cpl_early_valid_q) || (|cpl_valid_q)) begin
        cpl_valid_q <= cpl_early_valid_q;
      end
    end
  end

  // The flops keep only what a source can set, because synthesis ties a flop
  // without reset that only ever loads one value to its power-up value. The
  // link sources name tags below NUM_TAGS and the TX abort lane always reports
  // ERR_NOT_SENT. Ingress completes local tokens only, with the first four
  // error codes, so we keep the local index and three code bits. The priority
  // of each source is the constant CPL_PRIORITY.
  always_ff @(posedge clk) begin
    for (int i = 0; i <= CPL_TX_ABORT; i++) begin
      if (cpl_in_valid[i]) begin
        link_early_tag_q[i] <= cpl_in_token[i][TAG_W-1:0];
      end
      if (cpl_early_valid_q[i]) begin
        link_tag_q[i] <= link_early_tag_q[i];
      end
    end

    for (int i = 0; i < CPL_TX_ABORT; i++) begin
      if (cpl_in_valid[i]) begin
        link_early_code_q[i] <= cpl_in_code[i];
      end
      if (cpl_early_valid_q[i]) begin
        link_code_q[i] <= link_early_code_q[i];
      end
    end

    if (cpl_in_valid[CPL_LOCAL]) begin
      local_early_index_q <= cpl_in_token[CPL_LOCAL][LOCAL_W-1:0];
      local_early_code_q  <= cpl_in_code[CPL_LOCAL][LOCAL_CODE_W-1:0];
    end
    if (cpl_early_valid_q[CPL_LOCAL]) begin
      local_index_q <= local_early_index_q;
      local_code_q  <= local_early_code_q;
    end
  end

  // Completed tokens and codes
  always_comb begin
    for (int i = 0; i <= CPL_TX_ABORT; i++) begin
      cpl_token_q[i] = TOKEN_W'(link_tag_q[i]);
    end
    for (int i = 0; i < CPL_TX_ABORT; i++) begin
      cpl_code_q[i] = link_code_q[i];
    end
    cpl_code_q[CPL_TX_ABORT] = atl_pkg::ERR_NOT_SENT;
    cpl_token_q[CPL_LOCAL] = TOKEN_W'(NUM_TAGS) + TOKEN_W'(local_index_q);
    cpl_code_q[CPL_LOCAL] = atl_pkg::err_code_e'(atl_pkg::ERR_W'(local_code_q));
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cpl_bits;
  assign unused_cpl_bits = ^{
    cpl_in_token[CPL_MATCH][TAG_W],
    cpl_in_token[CPL_LANE0][TAG_W],
    cpl_in_token[CPL_LANE1][TAG_W],
    cpl_in_token[CPL_TX_ABORT][TAG_W],
    cpl_in_token[CPL_LOCAL][TOKEN_W-1:LOCAL_W],
    cpl_in_code[CPL_TX_ABORT],
    cpl_in_code[CPL_LOCAL][atl_pkg::ERR_W-1:LOCAL_CODE_W],
    cpl_match.priority_return,
    cpl_lane0.priority_return,
    cpl_lane1.priority_return,
    cpl_tx_abort.priority_return,
    cpl_local.priority_return
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Attributes of completed tokens
  always_comb begin
    for (int i = 0; i <= CPL_TX_ABORT; i++) begin
      cpl_write[i] = tag_attr[link_tag_q[i]].write;
      cpl_id[i] = tag_attr[link_tag_q[i]].id;
      cpl_head[i] = tag_at_head[link_tag_q[i]];
    end
    cpl_write[CPL_LOCAL] = local_attr[local_entry(local_index_q)].write;
    cpl_id[CPL_LOCAL] = local_attr[local_entry(local_index_q)].id;
    cpl_head[CPL_LOCAL] = local_at_head[local_entry(local_index_q)];
  end

  // Readiness. A token becomes ready in exactly two ways: it completes while it
  // waits at the head (done while head), or the walk stops on it because it was
  // not done, must give way to aborted tokens or was parked and not loaded (head
  // while done). A completion in the cycle of the stop is forwarded here, or the
  // ID would hang.
  always_comb begin
    ready_set = '0;
    for (int i = 0; i < NUM_CPL; i++) begin
      if (cpl_valid_q[i] && cpl_head[i]) begin
        ready_set[cpl_write[i]][cpl_id[i]] = 1'b1;
      end
    end
    for (int ch = 0; ch < 2; ch++) begin
      stop_hit[ch] = 1'b0;
      for (int i = 0; i < NUM_CPL; i++) begin
        if (cpl_valid_q[i] && cpl_token_q[i] == stop_token[ch]) begin
          stop_hit[ch] = 1'b1;
        end
      end
      stop_ready[ch] = stop[ch] & (stop_done[ch] | stop_hit[ch]);
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TOKENS; t++) begin
      done_set[t] = 1'b0;
      for (int i = 0; i < NUM_CPL; i++) begin
        if (cpl_valid_q[i] && cpl_token_q[i] == TOKEN_W'(t)) begin
          done_set[t] = 1'b1;
        end
      end
      head_clr[t] = done_set[t] & at_head_q[t];
      done_clr[t] = 1'b0;
      head_set[t] = 1'b0;
      for (int ch = 0; ch < 2; ch++) begin
        if (take[ch] && cand_token[ch] == TOKEN_W'(t)) begin
          done_clr[t] = 1'b1;
        end
        if (stop[ch] && !stop_ready[ch] && stop_token[ch] == TOKEN_W'(t)) begin
          head_set[t] = 1'b1;
        end
        if (append_head[ch] && app_token_q == TOKEN_W'(t)) begin
          head_set[t] = 1'b1;
        end
      end
    end
  end

  // Append attributes, in gated groups of tokens
  token_attr_t [NUM_TOKENS-1:0] attr_q;

  atl_gated_bank #(
      .WIDTH     ($bits(token_attr_t)),
      .DEPTH     (NUM_TOKENS),
      .GROUP_SIZE(TOKEN_BANK)
  ) u_attr_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (app_valid_q),
      .waddr(app_token_q),
      .wdata({app_id_q, app_write_q, app_reserve_q, app_len_q}),
      .q    (attr_q)
  );

  assign tag_attr = attr_q[NUM_TAGS-1:0];
  assign local_attr = attr_q[NUM_TOKENS-1:NUM_TAGS];

  // Token state in gated banks
  //
  // Codes and flags keep their own gates, as several completions write them at once.
  // A bank of local tokens alone keeps three code bits, as only ingress completes them.
  for (genvar bank = 0; bank < NUM_TOKEN_BANKS; bank++) begin : g_token_bank
    localparam int unsigned FIRST = bank * TOKEN_BANK;
    localparam int unsigned LAST = ((bank + 1) * TOKEN_BANK < NUM_TOKENS) ?
        (bank + 1) * TOKEN_BANK : NUM_TOKENS;
    localparam int unsigned CODE_W = (FIRST >= NUM_TAGS) ? LOCAL_CODE_W : atl_pkg::ERR_W;
    localparam int unsigned TAG_LAST = (LAST < NUM_TAGS) ? LAST : NUM_TAGS;

    logic [LAST-FIRST-1:0] cpl_en;
    atl_pkg::err_code_e cpl_code[LAST-FIRST];
    logic app_bank_en;
    logic cpl_bank_en;
    logic state_en;
    logic cpl_clk;
    logic state_clk;

    function automatic logic in_token_bank(input logic [TOKEN_W-1:0] token);
      in_token_bank = ((32'(token) >> $clog2(TOKEN_BANK)) == bank);
    endfunction

    always_comb begin
      for (int t = 0; t < LAST - FIRST; t++) begin
        cpl_en[t]   = 1'b0;
        cpl_code[t] = atl_pkg::ERR_NONE;
        for (int i = 0; i < NUM_CPL; i++) begin
          if (cpl_valid_q[i] && cpl_token_q[i] == TOKEN_W'(FIRST + t)) begin
            cpl_en[t]   = 1'b1;
            cpl_code[t] = cpl_code_q[i];
          end
        end
      end
    end

    // Gate enables compare the bank number only
    always_comb begin
      app_bank_en = app_valid_q && in_token_bank(app_token_q);
      cpl_bank_en = 1'b0;
      for (int i = 0; i < NUM_CPL; i++) begin
        cpl_bank_en = cpl_bank_en | (cpl_valid_q[i] && in_token_bank(cpl_token_q[i]));
      end
    end

    atl_clock_gate u_cpl_cg (
        .clk      (clk),
        .en       (cpl_bank_en),
        .test_en  (1'b0),
        .clk_gated(cpl_clk)
    );

    // Done and head flags change only on an append, a completion, or a take or stop
    // of a walk candidate or parked token. The gate opens for any of them on a token
    // of the bank, which keeps its enable off the done lookup of the walk.
    always_comb begin
      state_en = app_bank_en | cpl_bank_en | !rst_n;
      for (int ch = 0; ch < 2; ch++) begin
        state_en = state_en | (cand_valid[ch] && in_token_bank(cand_token[ch]));
        state_en = state_en | (park_valid[ch] && in_token_bank(park_token[ch]));
      end
    end

    atl_clock_gate u_state_cg (
        .clk      (clk),
        .en       (state_en),
        .test_en  (1'b0),
        .clk_gated(state_clk)
    );

    logic [LAST-FIRST-1:0] done_bank;
    logic [LAST-FIRST-1:0] at_head_bank;

    always_ff @(posedge state_clk) begin
      for (int t = 0; t < LAST - FIRST; t++) begin
        if (!rst_n) begin
          done_bank[t] <= 1'b0;
          at_head_bank[t] <= 1'b0;
        end else begin
          if (done_set[FIRST+t] || done_clr[FIRST+t]) begin
            done_bank[t] <= done_set[FIRST+t];
          end
          if (head_set[FIRST+t] || head_clr[FIRST+t]) begin
            at_head_bank[t] <= head_set[FIRST+t];
          end
        end
      end
    end

    logic [CODE_W-1:0] code_bank[LAST-FIRST];

    always_ff @(posedge cpl_clk) begin
      for (int t = 0; t < LAST - FIRST; t++) begin
        if (cpl_en[t]) begin
          code_bank[t] <= CODE_W'(cpl_code[t]);
        end
      end
    end

    for (genvar t = 0; t < LAST - FIRST; t++) begin : g_token
      assign done_q[FIRST+t] = done_bank[t];
      assign at_head_q[FIRST+t] = at_head_bank[t];
      assign code_q[FIRST+t] = atl_pkg::ERR_W'(code_bank[t]);
    end

    // Priority flags, for tags only, because ingress alone completes local tokens
    if (FIRST < NUM_TAGS) begin : g_tag_prio
      logic [TAG_LAST-FIRST-1:0] prio_set;
      logic [TAG_LAST-FIRST-1:0] prio_bank;

      always_comb begin
        for (int t = 0; t < TAG_LAST - FIRST; t++) begin
          prio_set[t] = 1'b0;
          for (int i = 0; i < NUM_CPL; i++) begin
            if (CPL_PRIORITY[i] && cpl_valid_q[i] && cpl_token_q[i] == TOKEN_W'(FIRST + t)) begin
              prio_set[t] = 1'b1;
            end
          end
        end
      end

      always_ff @(posedge cpl_clk) begin
        for (int t = 0; t < TAG_LAST - FIRST; t++) begin
          if (cpl_en[t]) begin
            prio_bank[t] <= prio_set[t];
          end
        end
      end

      assign prio_q[TAG_LAST-1:FIRST] = prio_bank;
    end
  end

  assign tag_done = done_q[NUM_TAGS-1:0];
  assign tag_at_head = at_head_q[NUM_TAGS-1:0];
  assign tag_code = code_q[NUM_TAGS-1:0];
  assign local_done = done_q[NUM_TOKENS-1:NUM_TAGS];
  assign local_at_head = at_head_q[NUM_TOKENS-1:NUM_TAGS];
  assign local_code = code_q[NUM_TOKENS-1:NUM_TAGS];

  // Local read lengths reach past four beats for unsupported bursts
  logic                                 local_len_write;
  logic [NUM_LOCAL-1:0][BEAT_CNT_W-1:0] local_len_bank;

  assign local_len_write = app_valid_q & (app_token_q >= TOKEN_W'(NUM_TAGS));

  atl_gated_bank #(
      .WIDTH     (BEAT_CNT_W),
      .DEPTH     (NUM_LOCAL),
      .GROUP_SIZE(NUM_LOCAL)
  ) u_local_len_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (local_len_write),
      .waddr(app_token_q[LOCAL_W-1:0]),
      .wdata(app_axi_len_q),
      .q    (local_len_bank)
  );

  for (genvar l = 0; l < NUM_LOCAL; l++) begin : g_local_len
    assign local_len_q[l] = local_len_bank[l];
  end

  // Order lists
  for (genvar ch = 0; ch < 2; ch++) begin : g_list
    assign list_append[ch] = app_valid_q & (app_write_q == ch[0]);

    // Candidate and parked token state
    assign cand_local[ch] = cand_token[ch][TAG_W];
    assign cand_tag[ch] = cand_token[ch][TAG_W-1:0];
    assign cand_index[ch] = local_entry(cand_token[ch][LOCAL_W-1:0]);
    assign cand_done[ch] = cand_local[ch] ? local_done[cand_index[ch]] : tag_done[cand_tag[ch]];
    assign cand_prio[ch] = !cand_local[ch] && prio_q[cand_tag[ch]];
    assign cand_code[ch] = atl_pkg::err_code_e'(cand_local[ch] ? local_code[cand_index[ch]] :
                                                tag_code[cand_tag[ch]]);
    assign park_local[ch] = park_token[ch][TAG_W];
    assign park_done[ch] = park_local[ch] ?
        local_done[local_entry(park_token[ch][LOCAL_W-1:0])] : tag_done[park_token[ch][TAG_W-1:0]];
    assign stop_done[ch] = park_valid[ch] ? park_done[ch] : cand_done[ch];

    always_comb begin
      for (int i = 0; i < NUM_CPL; i++) begin
        prio_valid[ch][i] = cpl_valid_q[i] & CPL_PRIORITY[i] & (cpl_write[i] == ch[0]);
      end
    end

    atl_rob_list #(
        .NUM_TOKENS(NUM_TOKENS),
        .TOKEN_W   (TOKEN_W),
        .ID_W      (ID_W),
        .NUM_SRC   (NUM_CPL)
    ) u_list (
        .clk         (clk),
        .rst_n       (rst_n),
        .append_valid(list_append[ch]),
        .append_token(app_token_q),
        .append_id   (app_id_q),
        .append_head (append_head[ch]),
        .ready_set   (ready_set[ch]),
        .stop_ready  (stop_ready[ch]),
        .prio_valid  (prio_valid[ch]),
        .prio_id     (cpl_id),
        .cand_valid  (cand_valid[ch]),
        .cand_token  (cand_token[ch]),
        .cand_id     (cand_id[ch]),
        .cand_popped (cand_popped[ch]),
        .cand_done   (cand_done[ch]),
        .cand_prio   (cand_prio[ch]),
        .engine_ready(engine_ready[ch]),
        .take        (take[ch]),
        .park_valid  (park_valid[ch]),
        .park_token  (park_token[ch]),
        .park_done   (park_done[ch]),
        .stop        (stop[ch]),
        .stop_token  (stop_token[ch]),
        .ready_push  (ready_push[ch]),
        .list_busy   (list_busy[ch])
    );
  end

  // Read return
  assign rd_take_link = !cand_local[CH_RD];
  assign rd_take_len = rd_take_link ? BEAT_CNT_W'(tag_attr[cand_tag[CH_RD]].len) :
      local_len_q[cand_index[CH_RD]];
  assign rd_take_reserve = rd_take_link ? tag_attr[cand_tag[CH_RD]].reserve :
      local_attr[cand_index[CH_RD]].reserve;

  atl_rob_rd #(
      .NUM_TAGS (NUM_TAGS),
      .TOKEN_W  (TOKEN_W),
      .ID_W     (ID_W),
      .DATA_W   (DATA_W),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_en      (port_en),
      .beat_valid   (rdata.valid),
      .beat_tag     (rdata.tag),
      .beat_index   (rdata.beat),
      .beat_data    (rdata.data),
      .take         (take[CH_RD]),
      .take_token   (cand_token[CH_RD]),
      .take_id      (cand_id[CH_RD]),
      .take_len     (rd_take_len),
      .take_code    (cand_code[CH_RD]),
      .take_reserved(rd_take_reserve),
      .take_has_data(rd_take_link && cand_code[CH_RD] == atl_pkg::ERR_NONE),
      .engine_ready (engine_ready[CH_RD]),
      .r_valid      (r_valid),
      .r_id         (r_id),
      .r_data       (r_data),
      .r_resp       (r_resp),
      .r_user       (r_user),
      .r_last       (r_last),
      .r_ready      (r_ready),
      .r_hold       (r_pend_next),
      .release_rsv  (r_release),
      .done_valid   (r_done_valid),
      .done_token   (r_done_token),
      .slot_avail   (slot_avail),
      .slot_push    (slot_push),
      .slot_queued  (slot_queued),
      .slot_init    (slot_init)
  );

  // Write return
  atl_rob_wr #(
      .TOKEN_W(TOKEN_W),
      .ID_W   (ID_W)
  ) u_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .port_en     (port_en),
      .take        (take[CH_WR]),
      .take_token  (cand_token[CH_WR]),
      .take_id     (cand_id[CH_WR]),
      .take_code   (cand_code[CH_WR]),
      .engine_ready(engine_ready[CH_WR]),
      .b_valid     (b_valid),
      .b_id        (b_id),
      .b_resp      (b_resp),
      .b_user      (b_user),
      .b_ready     (b_ready),
      .b_hold      (b_pend_next),
      .done_valid  (b_done_valid),
      .done_token  (b_done_token)
  );

  assign axi.rvalid = r_valid;
  assign axi.rid = r_id;
  assign axi.rdata = r_data;
  assign axi.rresp = r_resp;
  assign axi.ruser = r_user;
  assign axi.rlast = r_last;
  assign r_ready = axi.rready;
  assign axi.bvalid = b_valid;
  assign axi.bid = b_id;
  assign axi.bresp = b_resp;
  assign axi.buser = b_user;
  assign b_ready = axi.bready;

  // Return done, one per cycle. A channel whose return lost the port holds it, and
  // its engine leaves the output register empty for the next cycle, so at most one
  // waits per channel. The hold must be known in the cycle before, because the
  // R and B valids come from flops.
  assign r_link = r_done_valid & (r_done_token < TOKEN_W'(NUM_TAGS));
  assign b_link = b_done_valid & (b_done_token < TOKEN_W'(NUM_TAGS));
  assign r_ret_valid = r_pend_q | r_link;
  assign r_ret_tag = r_pend_q ? r_pend_tag_q : r_done_token[TAG_W-1:0];
  assign b_ret_valid = b_pend_q | b_link;
  assign b_ret_tag = b_pend_q ? b_pend_tag_q : b_done_token[TAG_W-1:0];
  assign grant_r = r_ret_valid & (!b_ret_valid | !turn_b_q);
  assign grant_b = b_ret_valid & !grant_r;
  assign r_pend_next = r_ret_valid & !grant_r;
  assign b_pend_next = b_ret_valid & !grant_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_pend_q <= 1'b0;
      b_pend_q <= 1'b0;
      turn_b_q <= 1'b0;
      ret_valid_q <= 1'b0;
    end else begin
      if (r_ret_valid) begin
        r_pend_q <= r_pend_next;
      end
      if (b_ret_valid) begin
        b_pend_q <= b_pend_next;
      end
      if (r_ret_valid && b_ret_valid) begin
        turn_b_q <= grant_r;
      end
      if (ret_valid_q || grant_r || grant_b) begin
        ret_valid_q <= grant_r | grant_b;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_link && !grant_r) begin
      r_pend_tag_q <= r_done_token[TAG_W-1:0];
    end
    if (b_link && !grant_b) begin
      b_pend_tag_q <= b_done_token[TAG_W-1:0];
    end
    if (grant_r || grant_b) begin
      ret_tag_q <= grant_r ? r_ret_tag : b_ret_tag;
    end
  end

  assign ret.valid = ret_valid_q;
  assign ret.tag   = ret_tag_q;

  // Local tokens back to ingress, one lane per engine. The flops load only on
  // a done or to end a pulse, so they sit still while the engines are idle.
  assign r_done_local = r_done_valid & !r_link;
  assign b_done_local = b_done_valid & !b_link;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_return_valid_q <= '0;
    end else begin
      if (r_done_local || local_return_valid_q[CH_RD]) begin
        local_return_valid_q[CH_RD] <= r_done_local;
      end
      if (b_done_local || local_return_valid_q[CH_WR]) begin
        local_return_valid_q[CH_WR] <= b_done_local;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_done_local) begin
      local_return_index_q[CH_RD] <= local_entry(r_done_token[LOCAL_W-1:0]);
    end
    if (b_done_local) begin
      local_return_index_q[CH_WR] <= local_entry(b_done_token[LOCAL_W-1:0]);
    end
  end

  assign alloc.local_return_valid = local_return_valid_q;
  assign alloc.local_return_index = local_return_index_q;

  // Read beat reservations back to ingress. A release waits RELEASE_DELAY cycles
  // so that its slot has passed through the free list RAM before ingress can
  // reserve it again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_q <= '0;
    end else if (r_release || (|release_q)) begin
      release_q <= {release_q[RELEASE_DELAY-2:0], r_release};
    end
  end

  assign alloc.rsv_return = release_q[RELEASE_DELAY-1];

  // Tokens in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (alloc.append_valid || r_done_valid || b_done_valid) begin
      inflight_q <= inflight_q + (TOKEN_W + 1)'(alloc.append_valid) -
          (TOKEN_W + 1)'(r_done_valid) - (TOKEN_W + 1)'(b_done_valid);
    end
  end

  assign pwr.rob_busy = (inflight_q != '0) | (|list_busy) | r_pend_q | b_pend_q | ret_valid_q;

endmodule

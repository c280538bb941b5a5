// Formal harness of the reorder buffer with 4 link tags, one local token and 2 IDs
module atl_rob_formal #(
    parameter int unsigned NUM_TAGS = 8,
    parameter int unsigned LINK_TAGS = 4,
    parameter int unsigned ID_W = 2,
    parameter logic [(1 << ID_W)-1:0] USED_IDS = 4'b0110,
    parameter int unsigned DATA_W = $clog2(NUM_TAGS) + atl_pkg::LEN_W,
    parameter int unsigned NUM_SLOTS = 4,
    parameter int unsigned READ_GAP = 9,
    parameter int unsigned WRITE_GAP = 7,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned TOKEN_W = TAG_W + 1,
    localparam int unsigned NUM_LOCAL = NUM_TAGS / 8,
    localparam int unsigned LOCAL_W = (NUM_LOCAL > 1) ? $clog2(NUM_LOCAL) : 1,
    localparam int unsigned NUM_TOKENS = NUM_TAGS + NUM_LOCAL,
    localparam int unsigned NUM_IDS = 1 << ID_W,
    localparam int unsigned LEN_W = atl_pkg::LEN_W,
    localparam int unsigned NUM_CPL = 5
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                port_en,
    // Ingress
    input logic                                append_valid,
    input logic [TOKEN_W-1:0]                  append_token,
    input logic [   ID_W-1:0]                  append_id,
    input logic                                append_write,
    input logic [  LEN_W-1:0]                  append_len,
    // Response matcher
    input logic                                beat_valid,
    input logic [  TAG_W-1:0]                  beat_tag,
    // Matcher, abort lanes, TX abort and ingress local completion
    input logic [NUM_CPL-1:0]                  cpl_valid,
    input logic [NUM_CPL-1:0][TOKEN_W-1:0]     cpl_token,
    input logic [NUM_CPL-1:0][        3:0]     cpl_code,
    // AXI
    input logic                                rready,
    input logic                                bready
);

  import atl_pkg::*;

  localparam int unsigned SEQ_W = $clog2(NUM_TOKENS) + 1;
  localparam int unsigned CPL_LOCAL = 4;
  localparam int unsigned GAP_W = 4;

  // Abort lanes and TX abort return with priority, the matcher and ingress without
  localparam logic [NUM_CPL-1:0] CPL_PRIORITY = 5'b01110;

  // Unit under proof
  atl_rob_alloc_if #(
      .NUM_TAGS(NUM_TAGS),
      .ID_W    (ID_W)
  ) alloc ();
  atl_rob_data_if #(
      .NUM_TAGS(NUM_TAGS),
      .DATA_W  (DATA_W)
  ) rdata ();
  atl_cpl_if #(.NUM_TAGS(NUM_TAGS)) cpl[NUM_CPL] ();
  atl_ret_if #(.NUM_TAGS(NUM_TAGS)) ret ();
  atl_axi_if #(
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) axi ();
  atl_pwr_if pwr ();

  atl_rob #(
      .NUM_TAGS (NUM_TAGS),
      .ID_W     (ID_W),
      .DATA_W   (DATA_W),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_rob (
      .clk         (clk),
      .rst_n       (rst_n),
      .port_en     (port_en),
      .alloc       (alloc.rob),
      .rdata       (rdata.rob),
      .cpl_match   (cpl[0].rob),
      .cpl_lane0   (cpl[1].rob),
      .cpl_lane1   (cpl[2].rob),
      .cpl_tx_abort(cpl[3].rob),
      .cpl_local   (cpl[4].rob),
      .ret         (ret.rob),
      .axi         (axi.slave_rsp),
      .pwr         (pwr.rob)
  );

  // Per-token shadow
  //
  // live: appended and its last R beat or its B not yet accepted
  // owed: link token whose AXI return is done and whose return-done is not yet seen
  // completed: one completion seen since the append
  logic [NUM_TOKENS-1:0]            live_q;
  logic [NUM_TOKENS-1:0]            owed_q;
  logic [NUM_TOKENS-1:0]            completed_q;
  logic [NUM_TOKENS-1:0]            write_q;
  logic [NUM_TOKENS-1:0][ID_W-1:0]  id_q;
  logic [NUM_TOKENS-1:0][SEQ_W-1:0] seq_q;
  logic [NUM_TOKENS-1:0][LEN_W-1:0] len_q;
  logic [NUM_TOKENS-1:0][3:0]       code_q;
  logic [NUM_TOKENS-1:0][LEN_W:0]   beats_q;

  // Per-ID sequence numbers of appends and returns, read list first
  logic [1:0][NUM_IDS-1:0][SEQ_W-1:0] app_seq_q;
  logic [1:0][NUM_IDS-1:0][SEQ_W-1:0] ret_seq_q;
  logic [NUM_IDS-1:0][LEN_W-1:0]      r_beat_q;

  // Inputs
  logic link_append;
  logic write;

  assign write = append_write;
  assign link_append = append_token < TOKEN_W'(NUM_TAGS);

  assign alloc.append_valid = append_valid;
  assign alloc.append_token = append_token;
  assign alloc.append_id = append_id;
  assign alloc.append_write = write;
  assign alloc.append_len = append_len;
  assign alloc.append_axi_len = 8'(append_len);
  assign alloc.append_reserve = link_append && !write;

  // Beats of a read come in order, and each carries its tag and beat number as data
  logic [LEN_W-1:0] beat_index;

  assign beat_index = LEN_W'(beats_q[beat_tag]);
  assign rdata.valid = beat_valid;
  assign rdata.tag = beat_tag;
  assign rdata.beat = beat_index;
  assign rdata.data = DATA_W'({beat_tag, beat_index});

  for (genvar i = 0; i < NUM_CPL; i++) begin : g_cpl
    assign cpl[i].valid = cpl_valid[i];
    assign cpl[i].token = cpl_token[i];
    assign cpl[i].code = err_code_e'(cpl_code[i]);
    assign cpl[i].priority_return = CPL_PRIORITY[i];
  end

  assign axi.rready = rready;
  assign axi.bready = bready;

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Events
  logic                  r_accept;
  logic                  b_accept;
  logic                  r_finish;
  logic [NUM_TOKENS-1:0] append_hit;
  logic [NUM_TOKENS-1:0] cpl_hit;
  logic [NUM_TOKENS-1:0] beat_hit;
  logic [NUM_TOKENS-1:0] finish_hit;
  logic [NUM_TOKENS-1:0] ret_hit;
  logic [NUM_TOKENS-1:0] head;

  assign r_accept = axi.rvalid && rready;
  assign b_accept = axi.bvalid && bready;

  // The token that AXI should see next on each ID, found from the shadow alone
  logic [TOKEN_W-1:0] r_token;
  logic               r_found;
  logic [TOKEN_W-1:0] b_token;
  logic               b_found;

  always_comb begin
    r_token = '0;
    r_found = 1'b0;
    b_token = '0;
    b_found = 1'b0;
    for (int t = 0; t < NUM_TOKENS; t++) begin
      head[t] = live_q[t] && seq_q[t] == ret_seq_q[write_q[t]][id_q[t]];
      if (head[t] && !write_q[t] && id_q[t] == axi.rid) begin
        r_token = TOKEN_W'(t);
        r_found = 1'b1;
      end
      if (head[t] && write_q[t] && id_q[t] == axi.bid) begin
        b_token = TOKEN_W'(t);
        b_found = 1'b1;
      end
    end
  end

  assign r_finish = r_accept && r_beat_q[axi.rid] == len_q[r_token];

  always_comb begin
    append_hit = '0;
    cpl_hit = '0;
    beat_hit = '0;
    finish_hit = '0;
    ret_hit = '0;
    append_hit[append_token] = append_valid;
    for (int i = 0; i < NUM_CPL; i++) begin
      cpl_hit[cpl_token[i]] |= cpl_valid[i];
    end
    beat_hit[beat_tag] = beat_valid;
    finish_hit[r_token] = r_finish;
    finish_hit[b_token] |= b_accept;
    ret_hit[ret.tag] = ret.valid;
  end

  // Shadow update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q      <= '0;
      owed_q      <= '0;
      completed_q <= '0;
      app_seq_q   <= '0;
      ret_seq_q   <= '0;
      r_beat_q    <= '0;
      beats_q     <= '0;
    end else begin
      live_q <= (live_q & ~finish_hit) | append_hit;
      owed_q <= (owed_q & ~ret_hit) | (finish_hit & ~(NUM_TOKENS'('1) << NUM_TAGS));
      completed_q <= (completed_q & ~append_hit) | cpl_hit;
      for (int t = 0; t < NUM_TOKENS; t++) begin
        if (append_hit[t]) begin
          beats_q[t] <= '0;
        end else if (beat_hit[t]) begin
          beats_q[t] <= beats_q[t] + 1'b1;
        end
      end
      if (append_valid) begin
        app_seq_q[write][append_id] <= app_seq_q[write][append_id] + 1'b1;
      end
      if (r_accept) begin
        r_beat_q[axi.rid] <= r_finish ? '0 : r_beat_q[axi.rid] + 1'b1;
      end
      if (r_finish) begin
        ret_seq_q[0][axi.rid] <= ret_seq_q[0][axi.rid] + 1'b1;
      end
      if (b_accept) begin
        ret_seq_q[1][axi.bid] <= ret_seq_q[1][axi.bid] + 1'b1;
      end
    end
    if (append_valid) begin
      write_q[append_token] <= write;
      id_q[append_token] <= append_id;
      seq_q[append_token] <= app_seq_q[write][append_id];
      len_q[append_token] <= write ? '0 : append_len;
    end
    for (int i = 0; i < NUM_CPL; i++) begin
      if (cpl_valid[i]) begin
        code_q[cpl_token[i]] <= cpl_code[i];
      end
    end
  end

  // Completion rules
  //
  // A completion names a live token that has none yet. Only the local source may
  // complete a token in the cycle of its append, as ingress does for local errors.
  // A link read completes without error only after all of its beats, and with an
  // error only when none arrived.
  logic [NUM_CPL-1:0] cpl_ok;

  always_comb begin
    for (int i = 0; i < NUM_CPL; i++) begin
      logic [TOKEN_W-1:0] token;
      logic [LEN_W:0] beats;
      token = cpl_token[i];
      beats = beats_q[token] + (LEN_W + 1)'(beat_hit[token]);
      cpl_ok[i] = ((live_q[token] && !append_hit[token]) ||
                   (i == CPL_LOCAL && append_hit[token] && token >= TOKEN_W'(NUM_TAGS))) &&
                  (!completed_q[token] || append_hit[token]);
      for (int j = 0; j < i; j++) begin
        if (cpl_valid[j] && cpl_token[j] == token) begin
          cpl_ok[i] = 1'b0;
        end
      end
      if (token < TOKEN_W'(NUM_TAGS) && !write_q[token] && !append_hit[token]) begin
        if (cpl_code[i] == 4'(ERR_NONE)) begin
          cpl_ok[i] &= beats == (LEN_W + 1)'(len_q[token]) + 1'b1;
        end else begin
          cpl_ok[i] &= beats == '0;
        end
      end
    end
  end

  // Credits of ingress, kept here from the buffer's returns as ingress keeps them
  localparam int unsigned COUNT_W = $clog2(NUM_SLOTS) + 1;

  logic [COUNT_W-1:0]   rsv_count_q;
  logic [COUNT_W-1:0]   rsv_take;
  logic [NUM_LOCAL-1:0] local_free_q;
  logic [NUM_LOCAL-1:0] local_take;
  logic [NUM_LOCAL-1:0] local_returned;
  logic [LOCAL_W-1:0]   append_index;

  assign append_index = LOCAL_W'(append_token - TOKEN_W'(NUM_TAGS));
  assign rsv_take = (append_valid && alloc.append_reserve) ? COUNT_W'(append_len) + 1'b1 : '0;

  always_comb begin
    local_take = '0;
    local_returned = '0;
    if (append_valid && !link_append) begin
      local_take[append_index] = 1'b1;
    end
    for (int k = 0; k < 2; k++) begin
      if (alloc.local_return_valid[k]) begin
        local_returned[alloc.local_return_index[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv_count_q  <= COUNT_W'(NUM_SLOTS);
      local_free_q <= '1;
    end else begin
      rsv_count_q  <= rsv_count_q - rsv_take + COUNT_W'(alloc.rsv_return);
      local_free_q <= (local_free_q & ~local_take) | local_returned;
    end
  end

  // Read beats reserved and not yet taken on R, beats taken in the last two
  // cycles, whose slots are still on their way through the free list, and local
  // tokens finished in the last cycle, all from the shadow
  logic                 rsv_taken;
  logic [COUNT_W-1:0]   rsv_beats_q;
  logic [1:0]           rsv_taken_q;
  logic [NUM_LOCAL-1:0] local_finished_q;

  assign rsv_taken = r_accept && r_token < TOKEN_W'(NUM_TAGS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv_beats_q <= '0;
      rsv_taken_q <= '0;
      local_finished_q <= '0;
    end else begin
      rsv_beats_q <= rsv_beats_q + rsv_take - COUNT_W'(rsv_taken);
      rsv_taken_q <= {rsv_taken_q[0], rsv_taken};
      local_finished_q <= finish_hit[NUM_TOKENS-1:NUM_TAGS];
    end
  end

  // Local tokens finished on AXI in the last cycle, per channel, and the free
  // local tokens counted from appends and returns
  localparam int unsigned LOCAL_COUNT_W = $clog2(NUM_LOCAL + 1) + 1;

  logic [1:0]               local_done;
  logic [1:0][LOCAL_W-1:0]  local_done_index;
  logic [1:0]               local_done_q;
  logic [1:0][LOCAL_W-1:0]  local_done_index_q;
  logic [LOCAL_COUNT_W-1:0] local_count_q;
  logic [LOCAL_COUNT_W-1:0] local_given;
  logic [NUM_LOCAL-1:0]     local_lane_hit[2];
  logic                     local_unowed;

  assign local_done[0] = r_finish && r_token >= TOKEN_W'(NUM_TAGS);
  assign local_done[1] = b_accept && b_token >= TOKEN_W'(NUM_TAGS);
  assign local_done_index[0] = LOCAL_W'(r_token - TOKEN_W'(NUM_TAGS));
  assign local_done_index[1] = LOCAL_W'(b_token - TOKEN_W'(NUM_TAGS));
  assign local_given = LOCAL_COUNT_W'(alloc.local_return_valid[0]) +
                       LOCAL_COUNT_W'(alloc.local_return_valid[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_done_q  <= '0;
      local_count_q <= LOCAL_COUNT_W'(NUM_LOCAL);
    end else begin
      local_done_q  <= local_done;
      local_count_q <= local_count_q + local_given - LOCAL_COUNT_W'(local_take != '0);
    end
    local_done_index_q <= local_done_index;
  end

  // A return names a token in range that finished in the last cycle, and no
  // token comes back on both lanes
  always_comb begin
    local_unowed = 1'b0;
    for (int k = 0; k < 2; k++) begin
      local_lane_hit[k] = '0;
      if (alloc.local_return_valid[k]) begin
        if (32'(alloc.local_return_index[k]) >= NUM_LOCAL) begin
          local_unowed = 1'b1;
        end else begin
          local_lane_hit[k][alloc.local_return_index[k]] = 1'b1;
        end
      end
    end
    if (((local_lane_hit[0] | local_lane_hit[1]) & ~local_finished_q) != '0 ||
        (local_lane_hit[0] & local_lane_hit[1]) != '0) begin
      local_unowed = 1'b1;
    end
  end

  // Interface rules of the neighbours
  //
  // Ingress appends a tag only after the table has seen its return-done, and a local
  // token only once the buffer has returned it. A link read reserves its beats from
  // the credits that came back. The matcher sends the beats of a live link read that
  // has not completed.
  //
  // Appends use IDs 1 and 2, one in each arbiter group, so both levels of the
  // round-robin pick are reached with two IDs.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    // port_en is low in reset and may also fall ahead of it, as at the top
    if (!rst_n) begin
      assume (!port_en);
    end
    if (append_valid) begin
      assume (USED_IDS[append_id]);
      if (link_append) begin
        assume (append_token < TOKEN_W'(LINK_TAGS));
        assume (!live_q[append_token] && !owed_q[append_token]);
        assume (write || rsv_count_q > COUNT_W'(append_len));
      end else begin
        assume (append_token < TOKEN_W'(NUM_TOKENS) && local_free_q[append_index]);
      end
    end
    for (int i = 0; i < NUM_CPL; i++) begin
      assume (!cpl_valid[i] || (cpl_token[i] < TOKEN_W'(NUM_TOKENS) && cpl_ok[i]));
      assume (cpl_code[i] <= 4'(ERR_REMOTE_TIMEOUT));
    end
    // Each source completes only the tokens and codes that it can produce
    for (int i = 0; i < CPL_LOCAL; i++) begin
      assume (!cpl_valid[i] || cpl_token[i] < TOKEN_W'(NUM_TAGS));
    end
    assume (!cpl_valid[CPL_LOCAL - 1] || cpl_code[CPL_LOCAL - 1] == 4'(ERR_NOT_SENT));
    assume (!cpl_valid[CPL_LOCAL] ||
            (cpl_token[CPL_LOCAL] >= TOKEN_W'(NUM_TAGS) &&
             cpl_code[CPL_LOCAL] >= 4'(ERR_UNSUPPORTED) &&
             cpl_code[CPL_LOCAL] <= 4'(ERR_TAGS_QUARANTINED)));
    if (beat_valid) begin
      assume (live_q[beat_tag] && !write_q[beat_tag] && !completed_q[beat_tag] &&
              !append_hit[beat_tag] && beats_q[beat_tag] <= (LEN_W + 1)'(len_q[beat_tag]));
    end
`ifdef ATL_FORMAL_PROGRESS
    assume (rready && bready);
    assume (port_en == rst_n);
`endif
  end

  // AXI handshake
  logic                         r_stall_q;
  logic                         b_stall_q;
  logic [ID_W+DATA_W+2+ERR_W:0] r_payload_q;
  logic [    ID_W+2+ERR_W-1:0] b_payload_q;

  logic                         port_en_q;

  always_ff @(posedge clk) begin
    port_en_q <= port_en;
    r_stall_q <= rst_n && port_en && axi.rvalid && !rready;
    b_stall_q <= rst_n && port_en && axi.bvalid && !bready;
    r_payload_q <= {axi.rid, axi.rdata, axi.rresp, axi.ruser, axi.rlast};
    b_payload_q <= {axi.bid, axi.bresp, axi.buser};
  end

  // Expected R beat
  logic              r_has_data;
  logic [DATA_W-1:0] r_data_expected;

  assign r_has_data = r_token < TOKEN_W'(NUM_TAGS) && code_q[r_token] == 4'(ERR_NONE);
  assign r_data_expected = r_has_data ? DATA_W'({r_token[TAG_W-1:0], r_beat_q[axi.rid]}) : '0;

  // Progress counters
  logic [1:0]                       returnable;
  logic [1:0][GAP_W-1:0]            gap_q;
  logic [NUM_TOKENS-1:0][1:0]       owed_age_q;
  logic                             owed_over;

  always_comb begin
    returnable = '0;
    for (int t = 0; t < NUM_TOKENS; t++) begin
      if (head[t] && completed_q[t]) begin
        returnable[write_q[t]] = 1'b1;
      end
    end
  end

  always_comb begin
    owed_over = 1'b0;
    for (int t = 0; t < NUM_TOKENS; t++) begin
      owed_over |= owed_age_q[t] > 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q <= '0;
      owed_age_q <= '0;
    end else begin
      gap_q[0] <= (returnable[0] && !r_accept && gap_q[0] != '1) ? gap_q[0] + 1'b1 : '0;
      gap_q[1] <= (returnable[1] && !b_accept && gap_q[1] != '1) ? gap_q[1] + 1'b1 : '0;
      for (int t = 0; t < NUM_TOKENS; t++) begin
        if (!owed_q[t] || ret_hit[t]) begin
          owed_age_q[t] <= '0;
        end else if (owed_age_q[t] != 2'd3) begin
          owed_age_q[t] <= owed_age_q[t] + 1'b1;
        end
      end
    end
  end

  // Shadow heads that have completed, per channel and ID
  logic [1:0][NUM_IDS-1:0] head_completed;

  always_comb begin
    head_completed = '0;
    for (int t = 0; t < NUM_TOKENS; t++) begin
      if (head[t] && completed_q[t]) begin
        head_completed[write_q[t]][id_q[t]] = 1'b1;
      end
    end
  end

  // Walk candidates loaded from the ready queue or the park register
  logic [1:0] sure_not_done;

  for (genvar ch = 0; ch < 2; ch++) begin : g_sure
    assign sure_not_done[ch] = u_rob.cand_valid[ch] && u_rob.g_list[ch].u_list.cand_sure &&
                               !u_rob.cand_done[ch];
  end

  // Tokens taken by an engine, against the shadow
  logic [1:0] taken_not_done;

  for (genvar ch = 0; ch < 2; ch++) begin : g_take
    assign taken_not_done[ch] = u_rob.take[ch] && !completed_q[u_rob.cand_token[ch]];
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && started_q) begin
`ifndef ATL_FORMAL_PROGRESS
`ifndef ATL_FORMAL_RETURNS
      // Ready set and committed walk candidates against the shadow
      a_ready_head_done : assert ((u_rob.g_list[0].u_list.ready_q & ~head_completed[0]) == '0 &&
                                  (u_rob.g_list[1].u_list.ready_q & ~head_completed[1]) == '0);
      a_sure_done : assert (sure_not_done == '0);
      a_take_done : assert (taken_not_done == '0);
`endif
`endif

`ifdef ATL_FORMAL_PROGRESS
      // Bounded progress with R and B ready held high
      a_gap_r : assert (gap_q[0] <= GAP_W'(READ_GAP));
      a_gap_b : assert (gap_q[1] <= GAP_W'(WRITE_GAP));
      a_ret_due : assert (!owed_over);
`elsif ATL_FORMAL_RETURNS
      // The order properties stay out of this task, because with them it does
      // not reach its depth in time. The safety task covers them.
`else
      // Per-ID order, exactly once, and the contents of each response
      if (r_accept) begin
        a_r_order : assert (r_found && completed_q[r_token]);
        a_r_code : assert (axi.ruser == code_q[r_token] &&
                           axi.rresp == axi_resp_of(err_code_e'(code_q[r_token])));
        a_r_last : assert (axi.rlast == (r_beat_q[axi.rid] == len_q[r_token]));
        a_r_data : assert (axi.rdata == r_data_expected);
      end
      if (b_accept) begin
        a_b_order : assert (b_found && completed_q[b_token]);
        a_b_code : assert (axi.buser == code_q[b_token] &&
                           axi.bresp == axi_resp_of(err_code_e'(code_q[b_token])));
      end
      a_r_stable : assert (!r_stall_q || (axi.rvalid && r_payload_q ==
                           {axi.rid, axi.rdata, axi.rresp, axi.ruser, axi.rlast}));
      a_b_stable : assert (!b_stall_q || (axi.bvalid && b_payload_q ==
                           {axi.bid, axi.bresp, axi.buser}));

      // Return-done to the table once per returned link token
      a_ret_owed : assert (!ret.valid || owed_q[ret.tag]);
`endif

      // Every credit comes back exactly once, a slot two cycles after its beat
      // was taken on R and a local token the cycle after its response. Only the
      // returns task is deep enough to see a slot come back.
      a_local_free : assert (local_free_q ==
                             ~(live_q[NUM_TOKENS-1:NUM_TAGS] | local_finished_q));
      a_rsv : assert (32'(rsv_count_q) + 32'(rsv_beats_q) + 32'(rsv_taken_q[0]) +
                      32'(rsv_taken_q[1]) == NUM_SLOTS);

      // Each return exactly when it is due, and never more credit than exists
      a_rsv_return_released : assert (!alloc.rsv_return || rsv_taken_q[1]);
      a_rsv_return_due : assert (!rsv_taken_q[1] || alloc.rsv_return);
      a_local_return_owed : assert (!local_unowed);
      a_local_return_rd : assert (!local_done_q[0] || (alloc.local_return_valid[0] &&
                                  alloc.local_return_index[0] == local_done_index_q[0]));
      a_local_return_wr : assert (!local_done_q[1] || (alloc.local_return_valid[1] &&
                                  alloc.local_return_index[1] == local_done_index_q[1]));
      a_rsv_capacity : assert (32'(rsv_count_q) <= NUM_SLOTS);
      a_local_capacity : assert (32'(local_count_q) <= NUM_LOCAL);
    end
  end

  // Covers of a link R beat, a slot and a local token coming back, and the
  // reuse of both. A reservation that takes the total since reset past
  // NUM_SLOTS must use a returned slot.
  logic [COUNT_W:0] reserved_total_q;
  logic             local_returned_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_total_q <= '0;
      local_returned_q <= 1'b0;
    end else begin
      if (32'(reserved_total_q) <= NUM_SLOTS) begin
        reserved_total_q <= reserved_total_q + (COUNT_W + 1)'(rsv_take);
      end
      local_returned_q <= local_returned_q | (alloc.local_return_valid != '0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && started_q) begin
      c_r_link_beat : cover (rsv_taken);
      c_rsv_return : cover (alloc.rsv_return);
      c_local_return : cover (alloc.local_return_valid != '0);
      c_ret_done : cover (ret.valid);
      c_slot_reused : cover (32'(reserved_total_q) + 32'(rsv_take) > NUM_SLOTS);
      c_local_reused : cover (local_returned_q && local_take != '0);
    end
  end

  // No valid in the cycle after port_en was low, in reset or not
  always @(posedge clk) begin
    if (started_q) begin
      a_port_idle : assert (port_en_q || (!axi.rvalid && !axi.bvalid));
    end
  end

endmodule

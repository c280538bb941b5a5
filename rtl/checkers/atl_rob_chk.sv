// Assertions on the reorder buffer, bound to atl_rob
module atl_rob_chk #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned DATA_W = atl_pkg::DATA_W,
    parameter int unsigned NUM_SLOTS = atl_pkg::NUM_SLOTS,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned TOKEN_W = TAG_W + 1,
    localparam int unsigned NUM_LOCAL = NUM_TAGS / 8,
    localparam int unsigned LOCAL_W = (NUM_LOCAL > 1) ? $clog2(NUM_LOCAL) : 1,
    localparam int unsigned NUM_TOKENS = NUM_TAGS + NUM_LOCAL,
    localparam int unsigned RSV_W = TAG_W + 1,
    localparam int unsigned SLOT_W = $clog2(NUM_SLOTS),
    localparam int unsigned FREE_CNT_W = $clog2(NUM_SLOTS + 3),
    localparam int unsigned NUM_CPL = 5,
    localparam int unsigned NUM_IDS = 1 << ID_W,
    localparam int unsigned CNT_W = $clog2(NUM_TOKENS + 1),
    localparam int unsigned MEMBER_W = ID_W - ID_W / 2,
    localparam int unsigned GROUP = 1 << MEMBER_W,
    localparam int unsigned NUM_GROUPS = NUM_IDS / GROUP,
    localparam int unsigned LEN_W = atl_pkg::LEN_W,
    localparam int unsigned MAX_BEATS = atl_pkg::MAX_BEATS,
    parameter int unsigned READ_GAP = 9,
    parameter int unsigned WRITE_GAP = 7,
    parameter int unsigned RELEASE_DELAY = 2
) (
    input logic clk,
    input logic rst_n,
    input logic port_en,

    // AXI R and B
    input logic                      r_valid,
    input logic                      r_ready,
    input logic [          ID_W-1:0] r_id,
    input logic [        DATA_W-1:0] r_data,
    input logic [               1:0] r_resp,
    input logic [atl_pkg::ERR_W-1:0] r_user,
    input logic                      r_last,
    input logic                      b_valid,
    input logic                      b_ready,
    input logic [          ID_W-1:0] b_id,
    input logic [               1:0] b_resp,
    input logic [atl_pkg::ERR_W-1:0] b_user,

    // Allocation
    input logic                 append_valid,
    input logic [  TOKEN_W-1:0] append_token,
    input logic [     ID_W-1:0] append_id,
    input logic                 append_write,
    input logic [    LEN_W-1:0] append_len,
    input logic [          7:0] append_axi_len,
    input logic                 append_reserve,

    // Credits back to ingress
    input logic                    rsv_return,
    input logic [1:0]              local_return_valid,
    input logic [1:0][LOCAL_W-1:0] local_return_index,

    // Completions and read beats as they arrive
    input logic [NUM_CPL-1:0]              cpl_in_valid,
    input logic [NUM_CPL-1:0][TOKEN_W-1:0] cpl_in_token,
    input logic [NUM_CPL-1:0][        3:0] cpl_in_code,
    input logic [NUM_CPL-1:0]              cpl_in_prio,
    input logic                            beat_in_valid,
    input logic [  TAG_W-1:0]              beat_in_tag,
    input logic [  LEN_W-1:0]              beat_in_index,
    input logic [ DATA_W-1:0]              beat_in_data,
    input logic                 app_valid_q,
    input logic [  TOKEN_W-1:0] app_token_q,

    // Completions and readiness
    input logic [NUM_CPL-1:0]              cpl_valid_q,
    input logic [NUM_CPL-1:0][TOKEN_W-1:0] cpl_token_q,
    input logic [NUM_CPL-1:0]              cpl_head,
    input logic [        1:0]              cand_valid,
    input logic [        1:0][TOKEN_W-1:0] cand_token,
    input logic [        1:0]              cand_popped,
    input logic [        1:0]              cand_done,
    input logic [        1:0]              cand_sure,
    input logic [        1:0]              cand_stop,
    input logic [        1:0]              park_stop,
    input logic [        1:0][TOKEN_W-1:0] stop_token,
    input logic [        1:0]              stop_ready,
    input logic [        1:0]              take,

    // Returns
    input logic               r_done_valid,
    input logic [TOKEN_W-1:0] r_done_token,
    input logic               b_done_valid,
    input logic [TOKEN_W-1:0] b_done_token,
    input logic               ret_valid,
    input logic [  TAG_W-1:0] ret_tag,
    input logic               ret_out_valid,
    input logic [  TAG_W-1:0] ret_out_tag,

    // Reservation and slots
    input logic                  r_release,
    input logic                  beat_valid,
    input logic                  slot_avail,
    input logic [FREE_CNT_W-1:0] slot_queued,
    input logic [      SLOT_W:0] slot_init,

    // Ready sets and priority counts of the read and write lists
    input logic [      1:0][   NUM_IDS-1:0] list_ready,
    input logic [      1:0][   NUM_IDS-1:0] list_prio_nz,
    input logic [      1:0][NUM_GROUPS-1:0] list_ready_any,
    input logic [      1:0][NUM_GROUPS-1:0] list_prio_any,
    input logic [CNT_W-1:0]                 rd_prio_cnt   [NUM_IDS],
    input logic [CNT_W-1:0]                 wr_prio_cnt   [NUM_IDS]
);

  logic [NUM_TOKENS-1:0] allocated_q;
  logic [NUM_TOKENS-1:0] completed_q;
  logic [NUM_TOKENS-1:0] served_q;
  logic [NUM_TOKENS-1:0] ret_owed_q;
  logic [NUM_TOKENS-1:0] serve_event;
  logic [NUM_TOKENS-1:0] complete_event;
  logic [NUM_TOKENS-1:0] finish_event;
  logic serve_twice;
  logic complete_twice;
  logic complete_unallocated;
  logic popped_unserved;
  logic ret_unowed;
  logic group_flag_wrong;
  logic prio_flag_wrong;
  logic two_stops;
  logic sure_not_done;

  // Shadow of each token's life
  always_comb begin
    serve_event = '0;
    complete_event = '0;
    finish_event = '0;
    serve_twice = 1'b0;
    complete_twice = 1'b0;
    complete_unallocated = 1'b0;
    popped_unserved = 1'b0;
    for (int i = 0; i < NUM_CPL; i++) begin
      if (cpl_valid_q[i]) begin
        if (complete_event[cpl_token_q[i]] || completed_q[cpl_token_q[i]]) begin
          complete_twice = 1'b1;
        end
        if (!allocated_q[cpl_token_q[i]]) begin
          complete_unallocated = 1'b1;
        end
        complete_event[cpl_token_q[i]] = 1'b1;
        if (cpl_head[i]) begin
          if (serve_event[cpl_token_q[i]] || served_q[cpl_token_q[i]]) begin
            serve_twice = 1'b1;
          end
          serve_event[cpl_token_q[i]] = 1'b1;
        end
      end
    end
    for (int ch = 0; ch < 2; ch++) begin
      if (stop_ready[ch]) begin
        if (serve_event[stop_token[ch]] || served_q[stop_token[ch]]) begin
          serve_twice = 1'b1;
        end
        serve_event[stop_token[ch]] = 1'b1;
      end
      if (take[ch] && !cand_popped[ch]) begin
        if (serve_event[cand_token[ch]] || served_q[cand_token[ch]]) begin
          serve_twice = 1'b1;
        end
        serve_event[cand_token[ch]] = 1'b1;
      end
      if (take[ch] && cand_popped[ch] && !served_q[cand_token[ch]]) begin
        popped_unserved = 1'b1;
      end
    end
    if (r_done_valid) begin
      finish_event[r_done_token] = 1'b1;
    end
    if (b_done_valid) begin
      finish_event[b_done_token] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated_q <= '0;
      completed_q <= '0;
      served_q <= '0;
    end else begin
      allocated_q <= allocated_q & ~finish_event;
      if (app_valid_q) begin
        allocated_q[app_token_q] <= 1'b1;
      end
      completed_q <= (completed_q | complete_event) & ~finish_event;
      served_q <= (served_q | serve_event) & ~finish_event;
    end
  end

  assign ret_unowed = ret_valid && !ret_owed_q[TOKEN_W'(ret_tag)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_owed_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (finish_event[t] || (ret_valid && ret_tag == TAG_W'(t))) begin
          ret_owed_q[t] <= finish_event[t];
        end
      end
    end
  end

  // Walk stops and committed candidates
  always_comb begin
    two_stops = 1'b0;
    sure_not_done = 1'b0;
    for (int ch = 0; ch < 2; ch++) begin
      if (cand_stop[ch] && park_stop[ch]) begin
        two_stops = 1'b1;
      end
      if (cand_valid[ch] && cand_sure[ch] && !cand_done[ch]) begin
        sure_not_done = 1'b1;
      end
    end
  end

  // Arbiter flags against the state they summarize
  always_comb begin
    group_flag_wrong = 1'b0;
    prio_flag_wrong  = 1'b0;
    for (int ch = 0; ch < 2; ch++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (list_ready_any[ch][g] != (|list_ready[ch][g*GROUP+:GROUP])) begin
          group_flag_wrong = 1'b1;
        end
        if (list_prio_any[ch][g] !=
            (|(list_ready[ch][g*GROUP+:GROUP] & list_prio_nz[ch][g*GROUP+:GROUP]))) begin
          group_flag_wrong = 1'b1;
        end
      end
    end
    for (int i = 0; i < NUM_IDS; i++) begin
      if (list_prio_nz[0][i] != (rd_prio_cnt[i] != '0) ||
          list_prio_nz[1][i] != (wr_prio_cnt[i] != '0)) begin
        prio_flag_wrong = 1'b1;
      end
    end
  end

  // Order model
  //
  // Each append takes the next sequence number of its ID and channel, and AXI must
  // return the token whose number is the next one to return. The token expected on
  // R or B is found from this model alone.
  localparam int unsigned SEQ_W = $clog2(NUM_TOKENS) + 1;
  localparam int unsigned CPL_LOCAL = 4;

  // Aborts from the two lanes and the TX stage ask for a priority return, the
  // matcher and ingress never do
  localparam logic [NUM_CPL-1:0] PRIORITY_SOURCES = 5'b01110;

  logic [NUM_TOKENS-1:0]            live_q;
  logic [NUM_TOKENS-1:0]            owed_q;
  logic [NUM_TOKENS-1:0]            done_q;
  logic [NUM_TOKENS-1:0]            m_write_q;
  logic [ID_W-1:0]                  m_id_q    [NUM_TOKENS];
  logic [SEQ_W-1:0]                 m_seq_q   [NUM_TOKENS];
  logic [7:0]                       m_len_q   [NUM_TOKENS];
  logic [3:0]                       m_code_q  [NUM_TOKENS];
  logic [LEN_W:0]                   m_beats_q [NUM_TOKENS];
  logic [DATA_W-1:0]                m_data_q  [NUM_TAGS][MAX_BEATS];
  logic [SEQ_W-1:0]                 app_seq_q [2][NUM_IDS];
  logic [SEQ_W-1:0]                 ret_seq_q [2][NUM_IDS];
  logic [7:0]                       r_beat_q  [NUM_IDS];

  logic                  r_accept;
  logic                  b_accept;
  logic                  r_finish;
  logic [TOKEN_W-1:0]    r_token;
  logic                  r_found;
  logic [TOKEN_W-1:0]    b_token;
  logic                  b_found;
  logic [1:0]            returnable;
  logic [1:0][NUM_IDS-1:0] head_done;
  logic [NUM_CPL-1:0]    cpl_ok;
  logic                  beat_ok;
  logic                  r_has_data;
  logic [DATA_W-1:0]     r_data_expected;

  logic [TOKEN_W-1:0]    beat_token;
  logic [TOKEN_W-1:0]    ret_token;

  assign r_accept = r_valid && r_ready;
  assign b_accept = b_valid && b_ready;
  assign beat_token = TOKEN_W'(beat_in_tag);
  assign ret_token = TOKEN_W'(ret_out_tag);

  always_comb begin
    r_token = '0;
    r_found = 1'b0;
    b_token = '0;
    b_found = 1'b0;
    returnable = '0;
    head_done = '0;
    for (int t = 0; t < NUM_TOKENS; t++) begin
      if (live_q[t] && m_seq_q[t] == ret_seq_q[m_write_q[t]][m_id_q[t]]) begin
        if (!m_write_q[t] && m_id_q[t] == r_id) begin
          r_token = TOKEN_W'(t);
          r_found = 1'b1;
        end
        if (m_write_q[t] && m_id_q[t] == b_id) begin
          b_token = TOKEN_W'(t);
          b_found = 1'b1;
        end
        if (done_q[t]) begin
          returnable[m_write_q[t]] = 1'b1;
          head_done[m_write_q[t]][m_id_q[t]] = 1'b1;
        end
      end
    end
  end

  assign r_finish = r_accept && r_beat_q[r_id] == m_len_q[r_token];
  assign r_has_data = r_token < TOKEN_W'(NUM_TAGS) && m_code_q[r_token] == 4'(atl_pkg::ERR_NONE);
  assign r_data_expected = r_has_data ?
      m_data_q[r_token[TAG_W-1:0]][r_beat_q[r_id][LEN_W-1:0]] : '0;

  // Neighbour rules: a completion names a live token without one (a local token may
  // complete in its append cycle), a link read completes without error after all of
  // its beats and with an error before any, and beats come in order before that.
  always_comb begin
    for (int i = 0; i < NUM_CPL; i++) begin
      logic [TOKEN_W-1:0] token;
      logic [LEN_W:0] beats;
      logic appended;
      token = cpl_in_token[i];
      appended = append_valid && append_token == token;
      beats = m_beats_q[token] + (LEN_W + 1)'(beat_in_valid && TOKEN_W'(beat_in_tag) == token);
      cpl_ok[i] = token < TOKEN_W'(NUM_TOKENS) &&
          ((live_q[token] && !appended) ||
           (i == CPL_LOCAL && appended && token >= TOKEN_W'(NUM_TAGS))) &&
          (!done_q[token] || appended);
      for (int j = 0; j < i; j++) begin
        if (cpl_in_valid[j] && cpl_in_token[j] == token) begin
          cpl_ok[i] = 1'b0;
        end
      end
      if (token < TOKEN_W'(NUM_TAGS) && !m_write_q[token] && !appended) begin
        if (cpl_in_code[i] == 4'(atl_pkg::ERR_NONE)) begin
          cpl_ok[i] &= beats == (LEN_W + 1)'(m_len_q[token]) + 1'b1;
        end else begin
          cpl_ok[i] &= beats == '0;
        end
      end
    end
    beat_ok = live_q[beat_token] && !m_write_q[beat_token] && !done_q[beat_token] &&
        beat_in_index <= LEN_W'(m_len_q[beat_token]) &&
        m_beats_q[beat_token] <= (LEN_W + 1)'(m_len_q[beat_token]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
      owed_q <= '0;
      done_q <= '0;
      for (int i = 0; i < NUM_IDS; i++) begin
        app_seq_q[0][i] <= '0;
        app_seq_q[1][i] <= '0;
        ret_seq_q[0][i] <= '0;
        ret_seq_q[1][i] <= '0;
        r_beat_q[i] <= '0;
      end
    end else begin
      if (r_finish) begin
        live_q[r_token] <= 1'b0;
        owed_q[r_token] <= r_token < TOKEN_W'(NUM_TAGS);
        ret_seq_q[0][r_id] <= ret_seq_q[0][r_id] + 1'b1;
      end
      if (b_accept) begin
        live_q[b_token] <= 1'b0;
        owed_q[b_token] <= b_token < TOKEN_W'(NUM_TAGS);
        ret_seq_q[1][b_id] <= ret_seq_q[1][b_id] + 1'b1;
      end
      if (r_accept) begin
        r_beat_q[r_id] <= r_finish ? '0 : r_beat_q[r_id] + 1'b1;
      end
      if (ret_out_valid) begin
        owed_q[ret_token] <= 1'b0;
      end
      if (append_valid) begin
        live_q[append_token] <= 1'b1;
        done_q[append_token] <= 1'b0;
        m_beats_q[append_token] <= '0;
        app_seq_q[append_write][append_id] <= app_seq_q[append_write][append_id] + 1'b1;
      end
      for (int i = 0; i < NUM_CPL; i++) begin
        if (cpl_in_valid[i]) begin
          done_q[cpl_in_token[i]] <= 1'b1;
        end
      end
      if (beat_in_valid) begin
        m_beats_q[beat_token] <= m_beats_q[beat_token] + 1'b1;
      end
    end
    if (append_valid) begin
      m_write_q[append_token] <= append_write;
      m_id_q[append_token] <= append_id;
      m_seq_q[append_token] <= app_seq_q[append_write][append_id];
      m_len_q[append_token] <= append_write ? '0 :
          (append_token < TOKEN_W'(NUM_TAGS)) ? 8'(append_len) : append_axi_len;
    end
    for (int i = 0; i < NUM_CPL; i++) begin
      if (cpl_in_valid[i]) begin
        m_code_q[cpl_in_token[i]] <= cpl_in_code[i];
      end
    end
    if (beat_in_valid) begin
      m_data_q[beat_in_tag][beat_in_index] <= beat_in_data;
    end
  end

  // Priority counts
  //
  // Each ID and channel counts its tokens that a priority source completed and the
  // walk has not yet taken.
  logic [NUM_TOKENS-1:0] prio_pending_q;
  logic [CNT_W-1:0]      prio_add      [2][NUM_IDS];
  logic [CNT_W-1:0]      prio_take     [2][NUM_IDS];
  logic [CNT_W-1:0]      prio_count_q  [2][NUM_IDS];
  logic                  prio_count_wrong;

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        prio_add[ch][i] = '0;
        prio_take[ch][i] = '0;
      end
    end
    for (int i = 0; i < NUM_CPL; i++) begin
      if (cpl_valid_q[i] && PRIORITY_SOURCES[i]) begin
        prio_add[m_write_q[cpl_token_q[i]]][m_id_q[cpl_token_q[i]]] += 1'b1;
      end
    end
    for (int ch = 0; ch < 2; ch++) begin
      if (take[ch] && prio_pending_q[cand_token[ch]]) begin
        prio_take[ch][m_id_q[cand_token[ch]]] += 1'b1;
      end
    end
    prio_count_wrong = 1'b0;
    for (int i = 0; i < NUM_IDS; i++) begin
      if (rd_prio_cnt[i] != prio_count_q[0][i] || wr_prio_cnt[i] != prio_count_q[1][i]) begin
        prio_count_wrong = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prio_pending_q <= '0;
      for (int ch = 0; ch < 2; ch++) begin
        for (int i = 0; i < NUM_IDS; i++) begin
          prio_count_q[ch][i] <= '0;
        end
      end
    end else begin
      for (int ch = 0; ch < 2; ch++) begin
        if (take[ch]) begin
          prio_pending_q[cand_token[ch]] <= 1'b0;
        end
        for (int i = 0; i < NUM_IDS; i++) begin
          prio_count_q[ch][i] <= prio_count_q[ch][i] + prio_add[ch][i] - prio_take[ch][i];
        end
      end
      for (int i = 0; i < NUM_CPL; i++) begin
        if (cpl_valid_q[i] && PRIORITY_SOURCES[i]) begin
          prio_pending_q[cpl_token_q[i]] <= 1'b1;
        end
      end
    end
  end

  // Channel idle while a response is due and ready is high
  logic [7:0] gap_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q[0] <= '0;
      gap_q[1] <= '0;
    end else begin
      gap_q[0] <= (returnable[0] && r_ready && !r_accept && gap_q[0] != '1) ? gap_q[0] + 1'b1 : '0;
      gap_q[1] <= (returnable[1] && b_ready && !b_accept && gap_q[1] != '1) ? gap_q[1] + 1'b1 : '0;
    end
  end

  // Credits
  //
  // Beats reserved by appends and not yet released, beats released and not yet
  // returned, local tokens appended and not yet done, and local tokens done and
  // not yet returned, all from the buffer's own events.
  localparam int unsigned CREDIT_W = RSV_W + 1;

  logic [ CREDIT_W-1:0]              rsv_held_q;
  logic [ CREDIT_W-1:0]              rsv_released_q;
  logic [ CREDIT_W-1:0]              rsv_take;
  logic [NUM_LOCAL-1:0]              local_held_q;
  logic [NUM_LOCAL-1:0]              local_owed_q;
  logic                              append_local;
  logic [  LOCAL_W-1:0]              append_index;
  logic [          1:0]              done_local;
  logic [          1:0][LOCAL_W-1:0] done_index;
  logic                              local_return_wrong;

  assign append_local = append_valid && append_token >= TOKEN_W'(NUM_TAGS);
  assign append_index = LOCAL_W'(append_token - TOKEN_W'(NUM_TAGS));
  assign done_local[0] = r_done_valid && r_done_token >= TOKEN_W'(NUM_TAGS);
  assign done_local[1] = b_done_valid && b_done_token >= TOKEN_W'(NUM_TAGS);
  assign done_index[0] = LOCAL_W'(r_done_token - TOKEN_W'(NUM_TAGS));
  assign done_index[1] = LOCAL_W'(b_done_token - TOKEN_W'(NUM_TAGS));
  assign rsv_take = (append_valid && append_reserve) ? CREDIT_W'(append_len) + 1'b1 : '0;

  always_comb begin
    local_return_wrong = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (local_return_valid[k] && (32'(local_return_index[k]) >= NUM_LOCAL ||
                                    !local_owed_q[local_return_index[k]])) begin
        local_return_wrong = 1'b1;
      end
    end
    if (local_return_valid == 2'b11 && local_return_index[0] == local_return_index[1]) begin
      local_return_wrong = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv_held_q <= '0;
      rsv_released_q <= '0;
      local_held_q <= '0;
      local_owed_q <= '0;
    end else begin
      rsv_held_q <= rsv_held_q + rsv_take - CREDIT_W'(r_release);
      rsv_released_q <= rsv_released_q + CREDIT_W'(r_release) - CREDIT_W'(rsv_return);
      for (int l = 0; l < NUM_LOCAL; l++) begin
        if (append_local && append_index == LOCAL_W'(l)) begin
          local_held_q[l] <= 1'b1;
        end
        for (int k = 0; k < 2; k++) begin
          if (done_local[k] && done_index[k] == LOCAL_W'(l)) begin
            local_held_q[l] <= 1'b0;
            local_owed_q[l] <= 1'b1;
          end
          if (local_return_valid[k] && local_return_index[k] == LOCAL_W'(l)) begin
            local_owed_q[l] <= 1'b0;
          end
        end
      end
    end
  end

  // Neighbour rules
  a_append_free :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      append_valid |-> !live_q[append_token] && !owed_q[append_token]);

  // Ingress appends a local token only once the buffer has returned it, and
  // reserves only beats that were never reserved or have come back
  a_append_local_returned :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      append_local |-> !local_held_q[append_index] && !local_owed_q[append_index]);

  a_append_reserve :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      append_valid && append_reserve |->
      32'(rsv_held_q) + 32'(rsv_released_q) + 32'(rsv_take) <= NUM_SLOTS);

  a_completion_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) (cpl_in_valid & ~cpl_ok) == '0);

  a_beat_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) beat_in_valid |-> beat_ok);

  // Each completion source sends only the tokens, codes and priority it can
  // produce. The buffer keeps no more of them than that.
  for (genvar i = 0; i < CPL_LOCAL; i++) begin : g_link_source
    a_link_token :
    assert property (@(posedge clk) disable iff (!rst_n || !port_en)
        cpl_in_valid[i] |-> cpl_in_token[i] < TOKEN_W'(NUM_TAGS));
  end

  a_abort_code :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      cpl_in_valid[CPL_LOCAL-1] |-> cpl_in_code[CPL_LOCAL-1] == 4'(atl_pkg::ERR_NOT_SENT));

  a_priority_source :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      (cpl_in_valid & (cpl_in_prio ^ PRIORITY_SOURCES)) == '0);

  a_local_source :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      cpl_in_valid[CPL_LOCAL] |-> cpl_in_token[CPL_LOCAL] >= TOKEN_W'(NUM_TAGS) &&
      cpl_in_code[CPL_LOCAL] >= 4'(atl_pkg::ERR_UNSUPPORTED) &&
      cpl_in_code[CPL_LOCAL] <= 4'(atl_pkg::ERR_TAGS_QUARANTINED));

  // Per-ID order, exactly once, and the contents of every response
  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) r_accept |-> r_found && done_q[r_token])
  else $error("R on ID %0d is not the next completed read of that ID", r_id);

  a_r_code :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      r_accept |-> r_user == m_code_q[r_token] &&
      r_resp == atl_pkg::axi_resp_of(atl_pkg::err_code_e'(m_code_q[r_token])));

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      r_accept |-> r_last == (r_beat_q[r_id] == m_len_q[r_token]));

  a_r_data :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) r_accept |-> r_data == r_data_expected);

  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) b_accept |-> b_found && done_q[b_token])
  else $error("B on ID %0d is not the next completed write of that ID", b_id);

  a_b_code :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      b_accept |-> b_user == m_code_q[b_token] &&
      b_resp == atl_pkg::axi_resp_of(atl_pkg::err_code_e'(m_code_q[b_token])));

  a_ret_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) ret_out_valid |-> owed_q[ret_token]);

  a_ret_due :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      rst_n && owed_q[ret_token] && !ret_out_valid |=> ret_out_valid);

  // Bounded progress
  a_gap_r :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) gap_q[0] <= 8'(READ_GAP));

  a_gap_b :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) gap_q[1] <= 8'(WRITE_GAP));

  // AXI handshakes. port_en drops the valids without a handshake, because a reset
  // of the unit follows.
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      port_en && r_valid && !r_ready |=>
      r_valid && $stable({r_id, r_data, r_resp, r_user, r_last}));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      port_en && b_valid && !b_ready |=> b_valid && $stable({b_id, b_resp, b_user}));

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !r_valid && !b_valid);

  a_no_valid_port_off :
  assert property (@(posedge clk) !port_en |=> !r_valid && !b_valid);

  // Token life
  a_ready_once :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) !serve_twice);

  // An ID is ready only while the oldest token it owes on that channel has completed
  a_ready_head_done :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      (list_ready[0] & ~head_done[0]) == '0 && (list_ready[1] & ~head_done[1]) == '0);

  a_popped_was_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) !popped_unserved);

  a_popped_done :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      cand_valid[0] && cand_popped[0] |-> cand_done[0]);

  a_popped_done_wr :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      cand_valid[1] && cand_popped[1] |-> cand_done[1]);

  a_one_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) !two_stops);

  a_sure_done :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) !sure_not_done);

  a_take_done :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      (take[0] |-> done_q[cand_token[0]]) and (take[1] |-> done_q[cand_token[1]]));

  a_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) !complete_twice);

  a_complete_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) !complete_unallocated);

  a_alloc_free_token :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) app_valid_q |-> !allocated_q[app_token_q]);

  a_finish_allocated_rd :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      r_done_valid |-> allocated_q[r_done_token] && completed_q[r_done_token]);

  a_finish_allocated_wr :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      b_done_valid |-> allocated_q[b_done_token] && completed_q[b_done_token]);

  a_return_once :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) !ret_unowed);

  // Credits back to ingress. A slot's reservation returns only after its
  // release has passed the delay line, and a local token the cycle after its
  // engine finished it, each exactly once.
  a_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      r_release |-> rsv_held_q != '0);

  a_rsv_return_released :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      rsv_return |-> rsv_released_q != '0);

  a_rsv_return_due :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      rst_n && r_release |-> ##RELEASE_DELAY rsv_return);

  a_local_return_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) !local_return_wrong);

  a_local_return_rd :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      rst_n && done_local[0] |=>
      local_return_valid[0] && local_return_index[0] == $past(done_index[0]));

  a_local_return_wr :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      rst_n && done_local[1] |=>
      local_return_valid[1] && local_return_index[1] == $past(done_index[1]));

  // Slot free list

  a_slot_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) beat_valid |-> slot_avail);

  a_group_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) !group_flag_wrong);

  a_prio_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) !prio_flag_wrong);

  a_prio_counts :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) !prio_count_wrong);

  a_slot_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) 32'(slot_queued) <= 32'(slot_init));

  // Credits as ingress counts them
  //
  // These take the R beats and responses from AXI, not the buffer's own release
  // and done strobes, so a return that comes early, late or twice breaks them.
  localparam int unsigned LOCAL_CNT_W = $clog2(NUM_LOCAL + 1) + 1;

  // The slot delay is fixed here instead of taken from the bind, so that a
  // change of the buffer's delay line fires these properties.
  localparam int unsigned SLOT_RETURN_DELAY = 2;

  logic [         CREDIT_W-1:0] credit_free_q;
  logic [         CREDIT_W-1:0] credit_unsent_q;
  logic [SLOT_RETURN_DELAY-1:0] credit_sent_q;
  logic [       NUM_TOKENS-1:0] credit_reserved_q;
  logic                         credit_beat;
  logic [         CREDIT_W-1:0] credit_in_flight;
  logic [        NUM_LOCAL-1:0] token_free_q;
  logic [        NUM_LOCAL-1:0] token_left_q;
  logic [        NUM_LOCAL-1:0] token_left;
  logic [        NUM_LOCAL-1:0] token_back;
  logic [      LOCAL_CNT_W-1:0] token_count_q;

  assign credit_beat = r_accept && r_found && credit_reserved_q[r_token];

  always_comb begin
    credit_in_flight = '0;
    for (int d = 0; d < SLOT_RETURN_DELAY; d++) begin
      credit_in_flight += CREDIT_W'(credit_sent_q[d]);
    end
    token_left = '0;
    token_back = '0;
    if (r_finish && r_token >= TOKEN_W'(NUM_TAGS)) begin
      token_left[LOCAL_W'(r_token - TOKEN_W'(NUM_TAGS))] = 1'b1;
    end
    if (b_accept && b_token >= TOKEN_W'(NUM_TAGS)) begin
      token_left[LOCAL_W'(b_token - TOKEN_W'(NUM_TAGS))] = 1'b1;
    end
    for (int k = 0; k < 2; k++) begin
      if (local_return_valid[k]) begin
        token_back[local_return_index[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_free_q <= CREDIT_W'(NUM_SLOTS);
      credit_unsent_q <= '0;
      credit_sent_q <= '0;
      credit_reserved_q <= '0;
      token_free_q <= '1;
      token_left_q <= '0;
      token_count_q <= LOCAL_CNT_W'(NUM_LOCAL);
    end else begin
      credit_free_q <= credit_free_q - rsv_take + CREDIT_W'(rsv_return);
      credit_unsent_q <= credit_unsent_q + rsv_take - CREDIT_W'(credit_beat);
      credit_sent_q <= {credit_sent_q[SLOT_RETURN_DELAY-2:0], credit_beat};
      if (append_valid) begin
        credit_reserved_q[append_token] <= append_reserve;
      end
      token_free_q <= (token_free_q & ~(NUM_LOCAL'(append_local) << append_index)) | token_back;
      token_left_q <= token_left;
      token_count_q <= token_count_q + LOCAL_CNT_W'(local_return_valid[0]) +
                       LOCAL_CNT_W'(local_return_valid[1]) - LOCAL_CNT_W'(append_local);
    end
  end

  // Every reserved slot is free at ingress, waiting for its R beat, or on its
  // way back for SLOT_RETURN_DELAY cycles after the beat
  a_rsv :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      32'(credit_free_q) + 32'(credit_unsent_q) + 32'(credit_in_flight) == NUM_SLOTS);

  // A local token is free at ingress unless it is live or left AXI in the last cycle
  a_local_free :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en)
      token_free_q == ~(live_q[NUM_TOKENS-1:NUM_TAGS] | token_left_q));

  a_rsv_capacity :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) 32'(credit_free_q) <= NUM_SLOTS);

  a_local_capacity :
  assert property (@(posedge clk) disable iff (!rst_n || !port_en) 32'(token_count_q) <= NUM_LOCAL);

endmodule

bind atl_rob atl_rob_chk #(
    .NUM_TAGS     (NUM_TAGS),
    .ID_W         (ID_W),
    .DATA_W       (DATA_W),
    .NUM_SLOTS    (NUM_SLOTS),
    .RELEASE_DELAY(RELEASE_DELAY)
) u_atl_rob_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_en(port_en),
    .r_valid(r_valid),
    .r_ready(r_ready),
    .r_id(r_id),
    .r_data(r_data),
    .r_resp(r_resp),
    .r_user(r_user),
    .r_last(r_last),
    .b_valid(b_valid),
    .b_ready(b_ready),
    .b_id(b_id),
    .b_resp(b_resp),
    .b_user(b_user),
    .append_valid(alloc.append_valid),
    .append_token(alloc.append_token),
    .append_id(alloc.append_id),
    .append_write(alloc.append_write),
    .append_len(alloc.append_len),
    .append_axi_len(alloc.append_axi_len),
    .append_reserve(alloc.append_reserve),
    .rsv_return(alloc.rsv_return),
    .local_return_valid(alloc.local_return_valid),
    .local_return_index(alloc.local_return_index),
    .cpl_in_valid(cpl_in_valid),
    .cpl_in_token(cpl_in_token),
    .cpl_in_code({cpl_in_code[4], cpl_in_code[3], cpl_in_code[2], cpl_in_code[1], cpl_in_code[0]}),
    .cpl_in_prio({
      cpl_local.priority_return,
      cpl_tx_abort.priority_return,
      cpl_lane1.priority_return,
      cpl_lane0.priority_return,
      cpl_match.priority_return
    }),
    .beat_in_valid(rdata.valid),
    .beat_in_tag(rdata.tag),
    .beat_in_index(rdata.beat),
    .beat_in_data(rdata.data),
    .app_valid_q(app_valid_q),
    .app_token_q(app_token_q),
    .cpl_valid_q(cpl_valid_q),
    .cpl_token_q(cpl_token_q),
    .cpl_head(cpl_head),
    .cand_valid(cand_valid),
    .cand_token(cand_token),
    .cand_popped(cand_popped),
    .cand_done(cand_done),
    .cand_sure({g_list[1].u_list.cand_sure, g_list[0].u_list.cand_sure}),
    .cand_stop({g_list[1].u_list.cand_stop, g_list[0].u_list.cand_stop}),
    .park_stop({g_list[1].u_list.park_stop, g_list[0].u_list.park_stop}),
    .stop_token(stop_token),
    .stop_ready(stop_ready),
    .take(take),
    .r_done_valid(r_done_valid),
    .r_done_token(r_done_token),
    .b_done_valid(b_done_valid),
    .b_done_token(b_done_token),
    .ret_valid(ret_valid_q),
    .ret_tag(ret_tag_q),
    .ret_out_valid(ret.valid),
    .ret_out_tag(ret.tag),
    .r_release(r_release),
    .beat_valid(rdata.valid),
    .slot_avail(slot_avail),
    .slot_queued(slot_queued),
    .slot_init(slot_init),
    .list_ready({g_list[1].u_list.ready_q, g_list[0].u_list.ready_q}),
    .list_prio_nz({g_list[1].u_list.prio_nz_q, g_list[0].u_list.prio_nz_q}),
    .list_ready_any({g_list[1].u_list.ready_any_q, g_list[0].u_list.ready_any_q}),
    .list_prio_any({g_list[1].u_list.prio_any_q, g_list[0].u_list.prio_any_q}),
    .rd_prio_cnt(g_list[0].u_list.prio_cnt_q),
    .wr_prio_cnt(g_list[1].u_list.prio_cnt_q)
);

// Gate proof of the reorder buffer's token banks and order lists, with the
// latch model of the clock gate
module atl_rob_gates #(
    parameter  int unsigned NUM_TAGS   = 8,
    parameter  int unsigned TOKEN_BANK = 4,
    parameter  int unsigned ID_W       = 2,
    parameter  int unsigned ID_BANK    = 2,
    parameter  int unsigned DATA_W     = 5,
    parameter  int unsigned NUM_SLOTS  = 4,
    localparam int unsigned TAG_W      = $clog2(NUM_TAGS),
    localparam int unsigned TOKEN_W    = TAG_W + 1,
    localparam int unsigned NUM_TOKENS = NUM_TAGS + NUM_TAGS / 8,
    localparam int unsigned NUM_IDS    = 1 << ID_W,
    localparam int unsigned LEN_W      = atl_pkg::LEN_W,
    localparam int unsigned NUM_CPL    = 5
) (
    input logic                                          clk,
    input logic                                          rst_free,
    input logic                                          port_en_free,
    // Reorder buffer
    input logic                                          append_valid_free,
    input logic               [TOKEN_W-1:0]              append_token_free,
    input logic               [   ID_W-1:0]              append_id_free,
    input logic                                          append_write_free,
    input logic               [  LEN_W-1:0]              append_len_free,
    input logic                                          append_reserve_free,
    input logic               [        7:0]              append_axi_len_free,
    input logic                                          beat_valid_free,
    input logic               [  TAG_W-1:0]              beat_tag_free,
    input logic               [  LEN_W-1:0]              beat_index_free,
    input logic               [ DATA_W-1:0]              beat_data_free,
    input logic               [NUM_CPL-1:0]              cpl_valid_free,
    input logic               [NUM_CPL-1:0][TOKEN_W-1:0] cpl_token_free,
    input atl_pkg::err_code_e [NUM_CPL-1:0]              cpl_code_free,
    input logic               [NUM_CPL-1:0]              cpl_prio_free,
    input logic                                          rready_free,
    input logic                                          bready_free,
    // Order list
    input logic                                          list_append_valid_free,
    input logic               [TOKEN_W-1:0]              list_append_token_free,
    input logic               [   ID_W-1:0]              list_append_id_free,
    input logic               [NUM_IDS-1:0]              ready_set_free,
    input logic               [NUM_CPL-1:0]              prio_valid_free,
    input logic               [NUM_CPL-1:0][   ID_W-1:0] prio_id_free,
    input logic                                          cand_done_free,
    input logic                                          cand_prio_free,
    input logic                                          engine_ready_free,
    input logic                                          park_done_free,
    input logic                                          stop_ready_free
);

  // Clock on alternate solver steps, inputs from flops
  atl_formal_clock u_clock (.clk(clk));

  logic rst_n;
  logic port_en;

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

  always_ff @(posedge clk) begin
    rst_n                <= !rst_free;
    port_en              <= port_en_free;
    alloc.append_valid   <= append_valid_free;
    alloc.append_token   <= append_token_free;
    alloc.append_id      <= append_id_free;
    alloc.append_write   <= append_write_free;
    alloc.append_len     <= append_len_free;
    alloc.append_reserve <= append_reserve_free;
    alloc.append_axi_len <= append_axi_len_free;
    rdata.valid          <= beat_valid_free;
    rdata.tag            <= beat_tag_free;
    rdata.beat           <= beat_index_free;
    rdata.data           <= beat_data_free;
    axi.rready           <= rready_free;
    axi.bready           <= bready_free;
  end

  for (genvar i = 0; i < NUM_CPL; i++) begin : g_cpl
    always_ff @(posedge clk) begin
      cpl[i].valid           <= cpl_valid_free[i];
      cpl[i].token           <= cpl_token_free[i];
      cpl[i].code            <= cpl_code_free[i];
      cpl[i].priority_return <= cpl_prio_free[i];
    end
  end

  atl_rob #(
      .NUM_TAGS  (NUM_TAGS),
      .ID_W      (ID_W),
      .DATA_W    (DATA_W),
      .NUM_SLOTS (NUM_SLOTS),
      .TOKEN_BANK(TOKEN_BANK)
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

  // The lists inside the buffer have one ID bank at these sizes, so a list of
  // its own is built with two
  logic                         list_append_valid;
  logic [TOKEN_W-1:0]           list_append_token;
  logic [   ID_W-1:0]           list_append_id;
  logic [NUM_IDS-1:0]           ready_set;
  logic [NUM_CPL-1:0]           prio_valid;
  logic [NUM_CPL-1:0][ID_W-1:0] prio_id;
  logic                         cand_done;
  logic                         cand_prio;
  logic                         engine_ready;
  logic                         park_done;
  logic                         stop_ready;

  always_ff @(posedge clk) begin
    list_append_valid <= list_append_valid_free;
    list_append_token <= list_append_token_free;
    list_append_id    <= list_append_id_free;
    ready_set         <= ready_set_free;
    prio_valid        <= prio_valid_free;
    prio_id           <= prio_id_free;
    cand_done         <= cand_done_free;
    cand_prio         <= cand_prio_free;
    engine_ready      <= engine_ready_free;
    park_done         <= park_done_free;
    stop_ready        <= stop_ready_free;
  end

  logic               take;
  logic               stop;
  logic [TOKEN_W-1:0] stop_token;
  logic [   ID_W-1:0] stop_id;
  logic [   ID_W-1:0] cand_id;

  /* verilator lint_off PINCONNECTEMPTY */
  atl_rob_list #(
      .NUM_TOKENS(NUM_TOKENS),
      .TOKEN_W   (TOKEN_W),
      .ID_W      (ID_W),
      .NUM_SRC   (NUM_CPL),
      .ID_BANK   (ID_BANK)
  ) u_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .append_valid(list_append_valid),
      .append_token(list_append_token),
      .append_id   (list_append_id),
      .append_head (),
      .ready_set   (ready_set),
      .stop_ready  (stop & stop_ready),
      .prio_valid  (prio_valid),
      .prio_id     (prio_id),
      .cand_valid  (),
      .cand_token  (),
      .cand_id     (cand_id),
      .cand_popped (),
      .cand_done   (cand_done),
      .cand_prio   (cand_prio),
      .engine_ready(engine_ready),
      .take        (take),
      .park_valid  (),
      .park_token  (),
      .park_done   (park_done),
      .stop        (stop),
      .stop_token  (stop_token),
      .ready_push  (),
      .list_busy   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Names inside the reorder buffer
  localparam int unsigned NUM_TOKEN_BANKS = (NUM_TOKENS + TOKEN_BANK - 1) / TOKEN_BANK;
  localparam int unsigned NUM_ID_BANKS = NUM_IDS / ID_BANK;

  logic [NUM_TOKEN_BANKS-1:0]              attr_clk;
  logic [NUM_TOKEN_BANKS-1:0]              code_clk;
  logic [NUM_TOKEN_BANKS-1:0]              state_clk;
  logic                                    attr_we;
  logic [        TOKEN_W-1:0]              attr_waddr;
  logic [        NUM_CPL-1:0]              cpl_valid;
  logic [        NUM_CPL-1:0][TOKEN_W-1:0] cpl_token;
  logic [     NUM_TOKENS-1:0]              state_change;

  for (genvar b = 0; b < NUM_TOKEN_BANKS; b++) begin : g_token_bank
    assign attr_clk[b]  = u_rob.u_attr_bank.g_group[b].u_gate.clk_gated;
    assign code_clk[b]  = u_rob.g_token_bank[b].u_cpl_cg.clk_gated;
    assign state_clk[b] = u_rob.g_token_bank[b].u_state_cg.clk_gated;
  end

  assign attr_we      = u_rob.u_attr_bank.we;
  assign attr_waddr   = u_rob.u_attr_bank.waddr;
  assign cpl_valid    = u_rob.cpl_valid_q;
  assign cpl_token    = u_rob.cpl_token_q;
  assign state_change = u_rob.done_set | u_rob.done_clr | u_rob.head_set | u_rob.head_clr;

  // Names inside the list
  logic [NUM_ID_BANKS-1:0] id_clk;
  logic                    live_clk;
  logic                    ready_clk;
  logic                    cand_tail;
  logic                    ready_change;
  logic                    prio_change;

  for (genvar b = 0; b < NUM_ID_BANKS; b++) begin : g_id_bank
    assign id_clk[b] = u_list.g_bank[b].u_cg.clk_gated;
  end

  assign live_clk     = u_list.u_live_cg.clk_gated;
  assign ready_clk    = u_list.u_ready_cg.clk_gated;
  assign cand_tail    = u_list.cand_tail;
  assign stop_id      = u_list.stop_id;
  assign ready_change = u_list.ready_change;
  assign prio_change  = u_list.prio_change;

  // Writes per token
  logic [NUM_TOKENS-1:0] attr_write;
  logic [NUM_TOKENS-1:0] code_write;
  logic [NUM_TOKENS-1:0] state_write;

  for (genvar t = 0; t < NUM_TOKENS; t++) begin : g_token
    localparam logic [TOKEN_W-1:0] T = TOKEN_W'(t);

    logic [NUM_CPL-1:0] cpl_hit;

    for (genvar i = 0; i < NUM_CPL; i++) begin : g_source
      assign cpl_hit[i] = cpl_valid[i] && cpl_token[i] == T;
    end

    assign attr_write[t]  = attr_we && attr_waddr == T;
    assign code_write[t]  = |cpl_hit;
    assign state_write[t] = !rst_n || state_change[t];
  end

  // Writes per ID: head and tail on append and stop, counts on priority events
  logic [NUM_IDS-1:0] id_write;
  logic [        1:0] list_write;

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id
    localparam logic [ID_W-1:0] I = ID_W'(id);

    logic [NUM_CPL-1:0] prio_hit;

    for (genvar s = 0; s < NUM_CPL; s++) begin : g_source
      assign prio_hit[s] = prio_valid[s] && prio_id[s] == I;
    end

    assign id_write[id] = !rst_n || (list_append_valid && list_append_id == I) ||
        (stop && stop_id == I) || (take && cand_prio && cand_id == I) || (|prio_hit);
  end

  // Live flags on append and on a take of a tail, ready set on a pick or a new ready
  // bit, and its priority flags also on a priority event
  assign list_write[0] = !rst_n || list_append_valid || (take && cand_tail);
  assign list_write[1] = !rst_n || ready_change || prio_change;

  // Checks
  atl_gate_check #(
      .NUM_ENTRIES(NUM_TOKENS),
      .GROUP_SIZE (TOKEN_BANK)
  ) u_attr_check (
      .clk      (clk),
      .write    (attr_write),
      .group_clk(attr_clk)
  );

  atl_gate_check #(
      .NUM_ENTRIES(NUM_TOKENS),
      .GROUP_SIZE (TOKEN_BANK)
  ) u_code_check (
      .clk      (clk),
      .write    (code_write),
      .group_clk(code_clk)
  );

  atl_gate_check #(
      .NUM_ENTRIES(NUM_TOKENS),
      .GROUP_SIZE (TOKEN_BANK)
  ) u_state_check (
      .clk      (clk),
      .write    (state_write),
      .group_clk(state_clk)
  );

  atl_gate_check #(
      .NUM_ENTRIES(NUM_IDS),
      .GROUP_SIZE (ID_BANK)
  ) u_id_check (
      .clk      (clk),
      .write    (id_write),
      .group_clk(id_clk)
  );

  atl_gate_check #(
      .NUM_ENTRIES(2),
      .GROUP_SIZE (1)
  ) u_list_check (
      .clk      (clk),
      .write    (list_write),
      .group_clk({ready_clk, live_clk})
  );

endmodule

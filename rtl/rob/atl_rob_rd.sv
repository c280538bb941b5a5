// Read data storage and the R beat pipeline.
// Each data beat from the matcher takes a slot from the slot free list, goes into
// the data RAM, and its slot number is recorded per tag and beat. A taken token
// streams its beats through two stages and a small queue into the R output
// register, and a slot is freed when its beat is accepted on AXI.
module atl_rob_rd #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned TOKEN_W = atl_pkg::TOKEN_W,
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned DATA_W = atl_pkg::DATA_W,
    parameter int unsigned NUM_SLOTS = atl_pkg::NUM_SLOTS,
    parameter int unsigned OUT_DEPTH = 3,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned SLOT_W = $clog2(NUM_SLOTS),
    localparam int unsigned SLOT_WORD_W = atl_pkg::MAX_BEATS * SLOT_W,
    localparam int unsigned BEAT_CNT_W = 8,
    localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1),
    localparam int unsigned FREE_CNT_W = $clog2(NUM_SLOTS + 3)
) (
    input logic clk,
    input logic rst_n,
    input logic port_en,

    // Data beats from the matcher
    input logic                      beat_valid,
    input logic [         TAG_W-1:0] beat_tag,
    input logic [atl_pkg::LEN_W-1:0] beat_index,
    input logic [        DATA_W-1:0] beat_data,

    // Token taken by the read walk
    input  logic                                take,
    input  logic               [   TOKEN_W-1:0] take_token,
    input  logic               [      ID_W-1:0] take_id,
    input  logic               [BEAT_CNT_W-1:0] take_len,
    input  atl_pkg::err_code_e                  take_code,
    input  logic                                take_reserved,
    input  logic                                take_has_data,
    output logic                                engine_ready,

    // AXI R
    output logic                      r_valid,
    output logic [          ID_W-1:0] r_id,
    output logic [        DATA_W-1:0] r_data,
    output logic [               1:0] r_resp,
    output logic [atl_pkg::ERR_W-1:0] r_user,
    output logic                      r_last,
    input  logic                      r_ready,
    input  logic                      r_hold,

    // Accepted beats
    output logic               release_rsv,
    output logic               done_valid,
    output logic [TOKEN_W-1:0] done_token,

    // Slot free list, for the checker
    output logic                  slot_avail,
    output logic                  slot_push,
    output logic [FREE_CNT_W-1:0] slot_queued,
    output logic [      SLOT_W:0] slot_init
);

  typedef struct packed {
    logic [TOKEN_W-1:0] token;
    logic               reserved;
    logic               has_data;
    logic [SLOT_W-1:0]  slot;
    logic               last;
    atl_pkg::err_code_e code;
    logic [ID_W-1:0]    id;
  } beat_info_t;

  localparam int unsigned INFO_W = $bits(beat_info_t);

  // Slot free list
  logic [SLOT_W:0] init_q;
  logic init_active;
  logic free_out_valid;
  logic [SLOT_W-1:0] free_out_slot;
  logic [SLOT_W-1:0] new_slot;
  logic free_pop;

  // Beat pipeline
  logic s1_valid_q;
  logic [TOKEN_W-1:0] s1_token_q;
  logic [ID_W-1:0] s1_id_q;
  logic [BEAT_CNT_W-1:0] s1_beat_q;
  logic [BEAT_CNT_W-1:0] s1_len_q;
  atl_pkg::err_code_e s1_code_q;
  logic s1_reserved_q;
  logic s1_data_q;
  logic s1_last;
  logic [SLOT_WORD_W-1:0] slot_word;
  logic [SLOT_W-1:0] s1_slot;
  logic credit;
  logic emit;
  logic s2_valid_q;
  beat_info_t s2_q;
  logic [DATA_W-1:0] ram_data;

  // Output queue
  logic out_valid;
  logic [OUT_CNT_W-1:0] out_count;
  beat_info_t out_info;
  logic [DATA_W-1:0] out_data;

  // Output register
  logic r_offer;
  logic r_load;
  logic r_pop;
  beat_info_t r_info;
  logic accept;

  // Slot numbers are handed out from a counter after reset, then from the RAM FIFO
  assign init_active = (init_q != (SLOT_W + 1)'(NUM_SLOTS));
  assign slot_avail = init_active | free_out_valid;
  assign new_slot = init_active ? init_q[SLOT_W-1:0] : free_out_slot;
  assign free_pop = beat_valid & !init_active;
  assign slot_init = init_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q <= '0;
    end else if (beat_valid && init_active) begin
      init_q <= init_q + 1'b1;
    end
  end

  // Only slots handed out come back, so the free list never fills
  /* verilator lint_off PINCONNECTEMPTY */
  atl_fifo_ram #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(SLOT_W)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slot_push),
      .in_ready (),
      .in_data  (r_info.slot),
      .out_valid(free_out_valid),
      .out_ready(free_pop),
      .out_data (free_out_slot),
      .count    (slot_queued)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Data and slot-number RAMs
  atl_ram_1r1w #(
      .WORDS(NUM_SLOTS),
      .WIDTH(DATA_W)
  ) u_data (
      .clk    (clk),
      .rd_en  (emit & s1_data_q),
      .rd_addr(s1_slot),
      .rd_data(ram_data),
      .wr_en  (beat_valid),
      .wr_addr(new_slot),
      .wr_data(beat_data),
      .wr_mask({DATA_W{1'b1}})
  );

  atl_ram_1r1w #(
      .WORDS(NUM_TAGS),
      .WIDTH(SLOT_WORD_W)
  ) u_slot (
      .clk    (clk),
      .rd_en  (take & take_has_data),
      .rd_addr(take_token[TAG_W-1:0]),
      .rd_data(slot_word),
      .wr_en  (beat_valid),
      .wr_addr(beat_tag),
      .wr_data({atl_pkg::MAX_BEATS{new_slot}}),
      .wr_mask(SLOT_WORD_W'({SLOT_W{1'b1}}) << (beat_index * SLOT_W))
  );

  // Stage 1: one beat per cycle while the output queue has room
  assign credit = (32'(out_count) + 32'(s2_valid_q)) < OUT_DEPTH;
  assign emit = s1_valid_q & credit;
  assign s1_last = (s1_beat_q == s1_len_q);
  assign s1_slot = slot_word[s1_beat_q[atl_pkg::LEN_W-1:0]*SLOT_W+:SLOT_W];
  assign engine_ready = !s1_valid_q | (emit & s1_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (take || emit) begin
      s1_valid_q <= take | !s1_last;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_token_q    <= take_token;
      s1_id_q       <= take_id;
      s1_len_q      <= take_len;
      s1_code_q     <= take_code;
      s1_reserved_q <= take_reserved;
      s1_data_q     <= take_has_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_beat_q <= '0;
    end else if (take) begin
      s1_beat_q <= '0;
    end else if (emit && !s1_last) begin
      s1_beat_q <= s1_beat_q + 1'b1;
    end
  end

  // Stage 2: the data RAM output joins its beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (emit || s2_valid_q) begin
      s2_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      s2_q.token    <= s1_token_q;
      s2_q.reserved <= s1_reserved_q;
      s2_q.has_data <= s1_data_q;
      s2_q.slot     <= s1_slot;
      s2_q.last     <= s1_last;
      s2_q.code     <= s1_code_q;
      s2_q.id       <= s1_id_q;
    end
  end

  // Output queue. Stage 1 emits only against free entries, so in_ready is not
  // needed.
  /* verilator lint_off PINCONNECTEMPTY */
  atl_fifo #(
      .DEPTH       (OUT_DEPTH),
      .WIDTH       (INFO_W + DATA_W),
      .GATE_STORAGE(1'b1)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_valid_q),
      .in_ready (),
      .in_data  ({s2_q, s2_q.has_data ? ram_data : {DATA_W{1'b0}}}),
      .out_valid(out_valid),
      .out_ready(r_pop),
      .out_data ({out_info, out_data}),
      .count    (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Output register. It takes the queue head when empty or when its beat is
  // accepted, unless r_hold says the return of the beat accepted now must wait.
  assign r_offer = out_valid & !r_hold;
  assign r_pop   = r_offer & r_load;
  assign accept  = r_valid & r_ready;

  atl_reg_slice #(
      .WIDTH     (INFO_W + DATA_W + 2),
      .SKID      (1'b0),
      .GATE_VALID(1'b1),
      .GATE_CLOCK(1'b1)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_en  (port_en),
      .in_valid (r_offer),
      .in_ready (r_load),
      .in_data  ({out_info, out_data, atl_pkg::axi_resp_of(out_info.code)}),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data ({r_info, r_data, r_resp})
  );

  assign r_id = r_info.id;
  assign r_user = r_info.code;
  assign r_last = r_info.last;

  assign slot_push = accept & r_info.has_data;
  assign release_rsv = accept & r_info.reserved;
  assign done_valid = accept & r_info.last;
  assign done_token = r_info.token;

endmodule

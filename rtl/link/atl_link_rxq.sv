// Receive queue of one VC that takes up to two beats per cycle and gives one.
// Entries alternate between two RAM banks, so two writes in a cycle land in
// different banks. Reads run one cycle ahead into a two-entry output stage.
// With CHECK_BEATS the queue also frames the messages of port 0 (the data
// lane) and shows a multi-beat message only once its end is in, together with
// its real beat count and whether its framing was broken. With CHECK_FIT a
// message whose real beats differ from those its first beat asks for is
// marked broken as it is written, so the reader needs no compare.
module atl_link_rxq #(
    parameter  int unsigned DEPTH       = 32,
    parameter  int unsigned WIDTH       = 706,
    parameter  bit          CHECK_BEATS = 1'b0,
    parameter  bit          CHECK_FIT   = 1'b0,
    localparam int unsigned CNT_W       = $clog2(DEPTH + 3),
    localparam int unsigned PTR_W       = $clog2(DEPTH),
    localparam int unsigned BANK_WORDS  = DEPTH / 2,
    localparam int unsigned BANK_W      = PTR_W - 1,
    localparam int unsigned LEN_W       = atl_pkg::LEN_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in0_valid,
    input  logic             in0_sop,
    input  logic             in0_eop,
    input  logic [LEN_W-1:0] in0_want,
    input  logic [WIDTH-1:0] in0_data,
    input  logic [WIDTH-1:0] in0_mask,
    input  logic             in1_valid,
    input  logic             in1_broken,
    input  logic [WIDTH-1:0] in1_data,
    input  logic [WIDTH-1:0] in1_mask,
    output logic             out_valid,
    input  logic             out_ready,
    output logic             out_start,
    output logic             out_broken,
    output logic [LEN_W-1:0] out_beats_m1,
    output logic [WIDTH-1:0] out_data,
    output logic [CNT_W-1:0] count
);

  // Framing columns stored above the caller's fields
  typedef struct packed {
    logic start;
    logic hold;
    logic broken;
  } frame_t;

  localparam int unsigned FRAME_W = CHECK_BEATS ? $bits(frame_t) : 0;
  localparam int unsigned RAM_W = WIDTH + FRAME_W;

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] wr_ptr_next;
  logic [PTR_W-1:0] rd_ptr;
  logic [CNT_W-1:0] ram_count;
  logic [      1:0] push_count;
  logic             ram_rd;
  logic             rd_room;
  logic             rd_bank;
  logic [      1:0] stage_held;
  logic             stage_valid;
  logic             stage_ready;
  logic [RAM_W-1:0] stage_data;

  // Words as stored
  logic [RAM_W-1:0] in0_word;
  logic [RAM_W-1:0] in0_word_mask;
  logic [RAM_W-1:0] in1_word;
  logic [RAM_W-1:0] in1_word_mask;

  // First and second write of the cycle, in arrival order
  logic             first_valid;
  logic [RAM_W-1:0] first_data;
  logic [RAM_W-1:0] first_mask;
  logic             second_valid;

  assign first_valid  = in0_valid | in1_valid;
  assign first_data   = in0_valid ? in0_word : in1_word;
  assign first_mask   = in0_valid ? in0_word_mask : in1_word_mask;
  assign second_valid = in0_valid & in1_valid;
  assign push_count   = {1'b0, in0_valid} + {1'b0, in1_valid};
  assign wr_ptr_next  = (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;

  // Banks
  logic              bank_wr_en  [2];
  logic [BANK_W-1:0] bank_wr_addr[2];
  logic [ RAM_W-1:0] bank_wr_data[2];
  logic [ RAM_W-1:0] bank_wr_mask[2];
  logic              bank_rd_en  [2];
  logic [ RAM_W-1:0] bank_rd_data[2];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      if (wr_ptr[0] == 1'(b)) begin
        bank_wr_en[b]   = first_valid;
        bank_wr_addr[b] = wr_ptr[PTR_W-1:1];
        bank_wr_data[b] = first_data;
        bank_wr_mask[b] = first_mask;
      end else begin
        bank_wr_en[b]   = second_valid;
        bank_wr_addr[b] = wr_ptr_next[PTR_W-1:1];
        bank_wr_data[b] = in1_word;
        bank_wr_mask[b] = in1_word_mask;
      end
    end

    assign bank_rd_en[b] = ram_rd & (rd_ptr[0] == 1'(b));

    atl_ram_1r1w #(
        .WORDS(BANK_WORDS),
        .WIDTH(RAM_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(rd_ptr[PTR_W-1:1]),
        .rd_data(bank_rd_data[b]),
        .wr_en  (bank_wr_en[b]),
        .wr_addr(bank_wr_addr[b]),
        .wr_data(bank_wr_data[b]),
        .wr_mask(bank_wr_mask[b])
    );
  end

  logic [RAM_W-1:0] ram_rd_data;

  assign ram_rd_data = bank_rd_data[rd_bank];
  assign ram_rd      = (ram_count != '0) && rd_room;
  assign count       = ram_count + CNT_W'(stage_held);

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      ram_count <= '0;
      rd_bank   <= 1'b0;
    end else begin
      if (first_valid) begin
        wr_ptr <= second_valid ? ((wr_ptr_next == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_next + 1'b1) :
            wr_ptr_next;
      end
      if (ram_rd) begin
        rd_ptr  <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
        rd_bank <= rd_ptr[0];
      end
      if (first_valid | ram_rd) begin
        ram_count <= ram_count + CNT_W'(push_count) - CNT_W'(ram_rd);
      end
    end
  end

  atl_read_stage #(
      .WIDTH(RAM_W)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_en    (ram_rd),
      .rd_room  (rd_room),
      .rd_data  (ram_rd_data),
      .out_valid(stage_valid),
      .out_ready(stage_ready),
      .out_data (stage_data),
      .held     (stage_held)
  );

  assign out_data = stage_data[WIDTH-1:0];

  if (CHECK_BEATS) begin : g_frame
    // A message waits for a verdict only once two of its beats are in the
    // queue, so half the queue depth is enough for the verdicts. One of them
    // sits in the head register.
    localparam int unsigned HOLD_DEPTH = DEPTH / 2;
    localparam logic [LEN_W-1:0] MAX_BEATS_M1 = '1;

    typedef struct packed {
      logic             broken;
      logic [LEN_W-1:0] beats_m1;
    } verdict_t;

    logic                 open_q;
    logic                 broken_q;
    logic                 decided_q;
    logic     [LEN_W-1:0] beats_m1_q;
    logic                 start;
    logic                 over;
    logic                 broken;
    logic     [LEN_W-1:0] beats_m1;
    logic                 one_beat_misfit;
    logic                 beats_misfit;
    frame_t               in0_frame;
    frame_t               in1_frame;
    frame_t               head;
    logic                 verdict_push;
    logic                 verdict_room;
    logic                 verdict_pop;
    verdict_t             verdict_in;
    logic                 gate_open;

    // Message framing on port 0. A beat taken while no message is open starts
    // one, even without its sop, so a stray beat never extends the message
    // before it. A start without sop, a sop inside a message and a fifth beat
    // break the message, which still ends only at its eop.
    assign start    = !open_q;
    assign over     = !start && (beats_m1_q == MAX_BEATS_M1);
    assign broken   = start ? !in0_sop : (broken_q || in0_sop || over);
    assign beats_m1 = start ? '0 : (over ? beats_m1_q : beats_m1_q + 1'b1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_q     <= 1'b0;
        broken_q   <= 1'b0;
        decided_q  <= 1'b0;
        beats_m1_q <= '0;
      end else if (in0_valid) begin
        open_q     <= !in0_eop;
        broken_q   <= broken;
        decided_q  <= !start && (decided_q || over);
        beats_m1_q <= beats_m1;
      end
    end

    // Fit against the beats that the first beat's header asks for
    if (CHECK_FIT) begin : g_fit
      logic [LEN_W-1:0] want_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          want_q <= '0;
        end else if (in0_valid && start) begin
          want_q <= in0_want;
        end
      end

      assign one_beat_misfit = (in0_want != '0);
      assign beats_misfit    = (beats_m1 != want_q);
    end else begin : g_no_fit
      assign one_beat_misfit = 1'b0;
      assign beats_misfit    = 1'b0;

      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_want;
      assign unused_want = ^in0_want;
      /* verilator lint_on UNUSEDSIGNAL */
    end

    // A one-beat message carries its verdict in its own entry
    assign in0_frame = '{
            start: start,
            hold: start && !in0_eop,
            broken: start && (!in0_sop || one_beat_misfit)
        };
    assign in1_frame = '{start: 1'b1, hold: 1'b0, broken: in1_broken};

    assign in0_word = {in0_frame, in0_data};
    assign in0_word_mask = {{FRAME_W{1'b1}}, in0_mask};
    assign in1_word = {in1_frame, in1_data};
    assign in1_word_mask = {{FRAME_W{1'b1}}, in1_mask};

    // A multi-beat message gets its verdict at its eop, or at its fifth beat
    // already, so that a message longer than the queue cannot stall it
    assign verdict_push = in0_valid && !start && !decided_q && (in0_eop || over);
    assign verdict_in = '{broken: broken || beats_misfit, beats_m1: beats_m1};

    // Verdict queue with its head in flops
    //
    // The reader's header and beat count leave the unit after a short share
    // of the cycle, so the verdict at the head must not come through the
    // queue's read mux. A verdict goes straight into an empty head register,
    // so the register adds no cycle.
    logic     head_valid_q;
    verdict_t head_verdict_q;
    logic     head_load;
    logic     bypass;
    logic     store_push;
    logic     store_room;
    logic     store_valid;
    verdict_t store_out;

    assign head_load    = !head_valid_q || verdict_pop;
    assign bypass       = head_load && !store_valid;
    assign store_push   = verdict_push && !bypass;
    assign verdict_room = bypass || store_room;

    /* verilator lint_off PINCONNECTEMPTY */
    atl_fifo #(
        .DEPTH(HOLD_DEPTH - 1),
        .WIDTH($bits(verdict_t))
    ) u_verdict (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (store_push),
        .in_ready (store_room),
        .in_data  (verdict_in),
        .out_valid(store_valid),
        .out_ready(head_load),
        .out_data (store_out),
        .count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_valid_q   <= 1'b0;
        head_verdict_q <= '0;
      end else if (head_load) begin
        head_valid_q <= store_valid || verdict_push;
        if (store_valid || verdict_push) begin
          head_verdict_q <= store_valid ? store_out : verdict_in;
        end
      end
    end

    // The head of a multi-beat message waits for its verdict
    assign head         = frame_t'(stage_data[RAM_W-1:WIDTH]);
    assign gate_open    = !head.hold || head_valid_q;
    assign out_valid    = stage_valid && gate_open;
    assign stage_ready  = out_ready && gate_open;
    assign verdict_pop  = out_valid && out_ready && head.hold;
    assign out_start    = head.start;
    assign out_broken   = head.hold ? head_verdict_q.broken : head.broken;
    assign out_beats_m1 = head.hold ? head_verdict_q.beats_m1 : '0;
  end else begin : g_plain
    assign in0_word      = in0_data;
    assign in0_word_mask = in0_mask;
    assign in1_word      = in1_data;
    assign in1_word_mask = in1_mask;
    assign out_valid     = stage_valid;
    assign stage_ready   = out_ready;
    assign out_start     = 1'b0;
    assign out_broken    = 1'b0;
    assign out_beats_m1  = '0;

    // Without framing the queue keeps no message state
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_frame;
    assign unused_frame = ^{in0_sop, in0_eop, in0_want, in1_broken};
    /* verilator lint_on UNUSEDSIGNAL */
  end

endmodule

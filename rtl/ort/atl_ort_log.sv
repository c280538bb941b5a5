// Error log records of timeout aborts. Captures from both abort lanes go into
// an 8-entry queue in capture order, lane 0 first. The oldest entry reads its
// context (AXI ID and address) in a cycle the matcher leaves the context RAM
// port idle, or takes the port once it has waited WAIT_LIMIT cycles, and leaves
// as a record one cycle later. While a queued tag sits in the free list,
// allocation is blocked, because it would overwrite the context.
module atl_ort_log #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    parameter int unsigned WAIT_LIMIT = 16,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned DEST_W = $clog2(NUM_DEST),
    localparam int unsigned GEN_W = atl_pkg::GEN_W
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic               [      1:0]             capture_valid,
    input  atl_pkg::err_code_e [      1:0]             capture_code,
    input  logic               [      1:0][ TAG_W-1:0] capture_tag,
    input  logic               [      1:0][ GEN_W-1:0] capture_gen,
    input  logic               [      1:0][DEST_W-1:0] capture_dest,
    input  logic                                       port_busy,
    output logic                                       steal,
    output logic                                       read_en,
    output logic               [TAG_W-1:0]             read_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // The record takes only the AXI ID and address from the context
    input  atl_pkg::atl_ctx_t                          read_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       push_valid,
    input  logic               [TAG_W-1:0]             push_tag,
    output logic                                       free_blocked,
    output logic               [      1:0]             lost,
           atl_log_if.source                           log
);

  // As deep as the register block's log, so a full queue fills the log by itself
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    atl_pkg::err_code_e code;
    logic [TAG_W-1:0]   tag;
    logic [GEN_W-1:0]   gen;
    logic [DEST_W-1:0]  dest;
  } entry_t;

  entry_t [QUEUE_DEPTH-1:0] entry_q;
  logic   [QUEUE_DEPTH-1:0] entry_valid_q;
  logic   [      PTR_W-1:0] write_ptr_q;
  logic   [      PTR_W-1:0] read_ptr_q;
  logic   [    COUNT_W-1:0] count_q;
  entry_t [            1:0] capture;

  for (genvar lane = 0; lane < 2; lane++) begin : g_capture
    assign capture[lane].code = capture_code[lane];
    assign capture[lane].tag  = capture_tag[lane];
    assign capture[lane].gen  = capture_gen[lane];
    assign capture[lane].dest = capture_dest[lane];
  end

  // Room, from the registered count only
  logic             full;
  logic             one_left;
  logic [      1:0] accept;
  logic [PTR_W-1:0] second_ptr;

  assign full       = (count_q == COUNT_W'(QUEUE_DEPTH));
  assign one_left   = (count_q == COUNT_W'(QUEUE_DEPTH - 1));

  assign accept[0]  = capture_valid[0] && !full;
  assign accept[1]  = capture_valid[1] && !full && !(one_left && capture_valid[0]);
  assign lost       = capture_valid & ~accept;

  assign second_ptr = capture_valid[0] ? write_ptr_q + 1'b1 : write_ptr_q;

  // Context read of the oldest entry
  logic pop;

  assign pop      = (count_q != '0) && !port_busy;
  assign read_en  = pop;
  assign read_tag = entry_q[read_ptr_q].tag;

  // Bounded wait for the port. A header in every cycle would otherwise hold the
  // oldest entry, and with a freed tag all allocation, for good. steal holds
  // off the matcher for one cycle and comes straight from a flop, because it
  // gates the matcher's ready.
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1);

  logic              waiting;
  logic [WAIT_W-1:0] wait_q;
  logic              steal_q;

  assign waiting = (count_q != '0) && !pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q  <= '0;
      steal_q <= 1'b0;
    end else if (waiting || (wait_q != '0) || steal_q) begin
      wait_q  <= waiting ? wait_q + 1'b1 : '0;
      steal_q <= waiting && (wait_q == WAIT_W'(WAIT_LIMIT - 1));
    end
  end

  assign steal = steal_q;

  // Queue entries
  //
  // Allocation block. A queued tag can be released by a late response or a
  // drain and pushed into the free list. We mark its entry at the push and
  // block every allocation until the entry has read its context. The mark is
  // a flop, so the block stays off the allocation path, and it is set a cycle
  // after the push, before the free FIFO can show the tag at its head.
  logic [QUEUE_DEPTH-1:0] freed_q;

  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry
    logic write_first;
    logic write_second;
    logic read_here;
    logic pushed;

    assign write_first  = accept[0] && (write_ptr_q == PTR_W'(e));
    assign write_second = accept[1] && (second_ptr == PTR_W'(e));
    assign read_here    = pop && (read_ptr_q == PTR_W'(e));
    assign pushed       = push_valid && entry_valid_q[e] && (entry_q[e].tag == push_tag);

    always_ff @(posedge clk) begin
      if (write_first) begin
        entry_q[e] <= capture[0];
      end else if (write_second) begin
        entry_q[e] <= capture[1];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_valid_q[e] <= 1'b0;
      end else if (write_first || write_second || read_here) begin
        entry_valid_q[e] <= write_first || write_second;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        freed_q[e] <= 1'b0;
      end else if (write_first || write_second || pushed) begin
        freed_q[e] <= !(write_first || write_second);
      end
    end
  end

  // Pointers and count
  logic [COUNT_W-1:0] count_next;

  assign count_next = count_q + COUNT_W'(accept[0]) + COUNT_W'(accept[1]) - COUNT_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if ((|accept) || pop) begin
      write_ptr_q <= write_ptr_q + PTR_W'(accept[0]) + PTR_W'(accept[1]);
      read_ptr_q  <= read_ptr_q + PTR_W'(pop);
      count_q     <= count_next;
    end
  end

  assign free_blocked = |(entry_valid_q & freed_q);

  // Record out in the cycle the context arrives
  logic   out_valid_q;
  entry_t out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (pop || out_valid_q) begin
      out_valid_q <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      out_q <= entry_q[read_ptr_q];
    end
  end

  assign log.valid    = out_valid_q;
  assign log.rec.code = out_q.code;
  assign log.rec.tag  = atl_pkg::TAG_W'(out_q.tag);
  assign log.rec.gen  = out_q.gen;
  assign log.rec.dest = atl_pkg::DEST_W'(out_q.dest);
  assign log.rec.id   = read_data.id;
  assign log.rec.addr = read_data.addr;

endmodule

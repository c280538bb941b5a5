// Response transmit of the completer: picks whole messages from the read,
// write, timeout and drain answer queues in turn and streams their beats.
// Stage 0 picks a beat and reads the context and data RAMs, stage 1 builds the
// beat, and a two-entry output queue absorbs the link's ready.
module atl_completer_tx #(
    parameter  int unsigned NUM_SLOTS  = atl_pkg::NUM_CPL_SLOTS,
    parameter  int unsigned NUM_CHUNKS = 16,
    parameter  int unsigned DATA_W     = atl_pkg::DATA_W,
    localparam int unsigned SLOT_W     = $clog2(NUM_SLOTS),
    localparam int unsigned CHUNK_W    = $clog2(NUM_CHUNKS),
    localparam int unsigned STRB_W     = DATA_W / 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [atl_pkg::NODE_W-1:0] src_node,

    input  logic                                      rd_valid,
    output logic                                      rd_ready,
    input  logic                 [        SLOT_W-1:0] rd_slot,
    input  logic                 [       CHUNK_W-1:0] rd_chunk,
    input  atl_pkg::rsp_status_e                      rd_status,
    input  logic                 [atl_pkg::LEN_W-1:0] rd_beats_m1,

    input  logic                              wr_valid,
    output logic                              wr_ready,
    input  logic                 [SLOT_W-1:0] wr_slot,
    input  atl_pkg::rsp_status_e              wr_status,

    input  logic              timeout_valid,
    output logic              timeout_ready,
    input  logic [SLOT_W-1:0] timeout_slot,

    input  logic              answer_valid,
    output logic              answer_take,
    input  atl_pkg::atl_hdr_t answer_hdr,

    output logic               ctx_rd_en,
    output logic [ SLOT_W-1:0] ctx_rd_addr,
    input  logic [       31:0] ctx_rd_data,
    output logic               data_rd_en,
    output logic [CHUNK_W+1:0] data_rd_addr,
    input  logic [ DATA_W-1:0] data_rd_data,

    output logic               sent_valid,
    output logic [ SLOT_W-1:0] sent_slot,
    output logic               chunk_free_valid,
    output logic [CHUNK_W-1:0] chunk_free,

           atl_msg_if.source cpl_data,
    output logic             busy
);

  import atl_pkg::*;

  typedef enum logic [1:0] {
    SRC_READ    = 2'd0,
    SRC_WRITE   = 2'd1,
    SRC_TIMEOUT = 2'd2,
    SRC_ANSWER  = 2'd3
  } source_e;

  // Context word, as written by the completer at allocation
  typedef struct packed {
    logic                 write;
    logic [NODE_W-1:0]    src;
    logic [LEN_W-1:0]     len;
    logic [CLASS_W-1:0]   tclass;
    logic [SESSION_W-1:0] session;
    logic [GEN_W-1:0]     gen;
    logic [HDR_TAG_W-1:0] tag;
  } ctx_t;

  // Drain answer fields taken from the tracker. The others are constants of
  // every answer, and flops without reset holding them would be tied off by
  // synthesis.
  typedef struct packed {
    logic [MARKER_W-1:0]  marker;
    logic [CLASS_W-1:0]   tclass;
    logic [NODE_W-1:0]    dst;
    logic [SESSION_W-1:0] session;
    logic [GEN_W-1:0]     gen;
    logic [HDR_TAG_W-1:0] tag;
  } answer_fields_t;

  // Header fields that a response can set. Responses leave the address, the
  // protection and the reserved field at zero, and every response type has
  // its top bit set, so stage 1 builds and the output queue holds the rest.
  typedef struct packed {
    rsp_status_e           status;
    logic [CLASS_W-1:0]    tclass;
    logic [NODE_W-1:0]     dst;
    atl_msg_fields_t       msg;
    logic [MSG_TYPE_W-2:0] mtype;
  } rsp_hdr_t;

  typedef struct packed {
    logic              sop;
    logic              eop;
    logic [LEN_W-1:0]  beats_m1;
    rsp_hdr_t          hdr;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] be;
  } beat_t;

  function automatic atl_hdr_t hdr_of(rsp_hdr_t fields);
    atl_hdr_t hdr;
    hdr        = pack_msg_fields(fields.msg);
    hdr.status = fields.status;
    hdr.tclass = fields.tclass;
    hdr.dst    = fields.dst;
    hdr.mtype  = msg_type_e'({1'b1, fields.mtype});
    return hdr;
  endfunction

  // Stage 0 state of the message in progress
  logic                         active;
  source_e                      cur_source;
  logic           [ SLOT_W-1:0] cur_slot;
  logic           [CHUNK_W-1:0] cur_chunk;
  logic           [  LEN_W-1:0] cur_beat;
  logic           [  LEN_W-1:0] cur_beats_m1;

  logic           [        3:0] request;
  logic           [        1:0] turn;
  logic           [        1:0] pick;
  logic                         pick_found;
  logic                         room;
  logic                         issue;
  logic                         start;
  logic                         issue_last;
  logic                         out_pop;
  logic           [        1:0] out_count;
  logic                         out_ready;

  // Stage 1
  logic                         s1_valid;
  source_e                      s1_source;
  logic                         s1_sop;
  logic                         s1_eop;
  logic           [  LEN_W-1:0] s1_beats_m1;
  rsp_status_e                  s1_status;
  logic                         s1_data;
  answer_fields_t               s1_answer;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                         unused_answer_bits;
  assign unused_answer_bits = ^{
    answer_hdr.addr,
    answer_hdr.reserved,
    answer_hdr.prot,
    answer_hdr.status,
    answer_hdr.len,
    answer_hdr.src,
    answer_hdr.mtype
  };
  /* verilator lint_on UNUSEDSIGNAL */

  assign request = {answer_valid, timeout_valid, wr_valid, rd_valid};

  // Round robin from the source after the last one served
  always_comb begin
    pick       = turn;
    pick_found = 1'b0;
    for (int k = 3; k >= 0; k--) begin
      if (request[2'(turn+2'(k))]) begin
        pick       = 2'(turn + 2'(k));
        pick_found = 1'b1;
      end
    end
  end

  assign room  = (2'(out_count) + 2'(s1_valid) - 2'(out_pop)) < 2'd2;
  assign start = !active && pick_found && room;
  assign issue = active ? room : start;

  // Beats of the picked message
  source_e                   beat_source;
  logic        [ SLOT_W-1:0] beat_slot;
  logic        [CHUNK_W-1:0] beat_chunk;
  logic        [  LEN_W-1:0] beat_index;
  logic        [  LEN_W-1:0] beat_count_m1;
  rsp_status_e               beat_status;

  always_comb begin
    beat_source   = active ? cur_source : source_e'(pick);
    beat_slot     = cur_slot;
    beat_chunk    = cur_chunk;
    beat_index    = active ? cur_beat : '0;
    beat_count_m1 = cur_beats_m1;
    beat_status   = RSP_OKAY;
    if (!active) begin
      unique case (source_e'(pick))
        SRC_READ: begin
          beat_slot     = rd_slot;
          beat_chunk    = rd_chunk;
          beat_count_m1 = (rd_status == RSP_OKAY) ? rd_beats_m1 : '0;
          beat_status   = rd_status;
        end
        SRC_WRITE: begin
          beat_slot     = wr_slot;
          beat_count_m1 = '0;
          beat_status   = wr_status;
        end
        SRC_TIMEOUT: begin
          beat_slot     = timeout_slot;
          beat_count_m1 = '0;
          beat_status   = RSP_TIMEOUT;
        end
        default: begin
          beat_count_m1 = '0;
        end
      endcase
    end
  end

  assign issue_last = issue && (beat_index == beat_count_m1);
  assign rd_ready = start && (source_e'(pick) == SRC_READ);
  assign wr_ready = start && (source_e'(pick) == SRC_WRITE);
  assign timeout_ready = start && (source_e'(pick) == SRC_TIMEOUT);
  assign answer_take = start && (source_e'(pick) == SRC_ANSWER);

  // RAM reads
  assign ctx_rd_en = start && (source_e'(pick) != SRC_ANSWER);
  assign ctx_rd_addr = beat_slot;
  assign data_rd_en = issue && (beat_source == SRC_READ) && (active || (rd_status == RSP_OKAY));
  assign data_rd_addr = {beat_chunk, beat_index};

  assign sent_valid = ctx_rd_en;
  assign sent_slot = beat_slot;
  assign chunk_free_valid = issue_last && (beat_source == SRC_READ);
  assign chunk_free = beat_chunk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      turn   <= '0;
    end else begin
      if (issue) begin
        active <= !issue_last;
      end
      if (start) begin
        turn <= pick + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cur_source   <= source_e'(pick);
      cur_slot     <= beat_slot;
      cur_chunk    <= beat_chunk;
      cur_beats_m1 <= beat_count_m1;
    end
    if (issue) begin
      cur_beat <= beat_index + 1'b1;
    end
  end

  // Stage 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (issue | s1_valid) begin
      s1_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_source   <= beat_source;
      s1_sop      <= !active;
      s1_eop      <= issue_last;
      s1_beats_m1 <= beat_count_m1;
      s1_data     <= data_rd_en;
      if (!active) begin
        s1_status <= beat_status;
      end
      if (start && (source_e'(pick) == SRC_ANSWER)) begin
        s1_answer <= '{
            marker: answer_hdr.marker,
            tclass: answer_hdr.tclass,
            dst: answer_hdr.dst,
            session: answer_hdr.session,
            gen: answer_hdr.gen,
            tag: answer_hdr.tag
        };
      end
    end
  end

  ctx_t     ctx;
  rsp_hdr_t s1_hdr;
  beat_t    s1_beat;
  beat_t    out_beat;

  assign ctx = ctx_t'(ctx_rd_data);

  always_comb begin
    s1_hdr = '0;
    if (s1_source == SRC_ANSWER) begin
      s1_hdr.mtype       = (MSG_TYPE_W - 1)'(MSG_DRAIN_ANSWER);
      s1_hdr.msg.tag     = s1_answer.tag;
      s1_hdr.msg.gen     = s1_answer.gen;
      s1_hdr.msg.session = s1_answer.session;
      s1_hdr.msg.marker  = s1_answer.marker;
      s1_hdr.tclass      = s1_answer.tclass;
      s1_hdr.dst         = s1_answer.dst;
      s1_hdr.status      = RSP_OKAY;
    end else begin
      s1_hdr.mtype       = (MSG_TYPE_W - 1)'(ctx.write ? MSG_WR_RSP : MSG_RD_RSP);
      s1_hdr.msg.tag     = ctx.tag;
      s1_hdr.msg.gen     = ctx.gen;
      s1_hdr.msg.session = ctx.session;
      s1_hdr.msg.len     = ctx.len;
      s1_hdr.tclass      = ctx.tclass;
      s1_hdr.dst         = ctx.src;
      s1_hdr.status      = s1_status;
    end
    s1_hdr.msg.src = src_node;
  end

  always_comb begin
    s1_beat          = '0;
    s1_beat.sop      = s1_sop;
    s1_beat.eop      = s1_eop;
    s1_beat.beats_m1 = s1_beats_m1;
    s1_beat.hdr      = s1_hdr;
    if (s1_data) begin
      s1_beat.data = data_rd_data;
      s1_beat.be   = '1;
    end
  end

  // Output queue
  atl_fifo #(
      .DEPTH(2),
      .WIDTH($bits(beat_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s1_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      // Stage 0 reserves room before it issues
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (s1_beat),
      .out_valid(cpl_data.valid),
      .out_ready(out_ready),
      .out_data (out_beat),
      .count    (out_count)
  );

  assign out_ready         = cpl_data.ready;
  assign out_pop           = cpl_data.valid & cpl_data.ready;
  assign cpl_data.sop      = out_beat.sop;
  assign cpl_data.eop      = out_beat.eop;
  assign cpl_data.vc       = 1'(VC_RSP);
  assign cpl_data.beats_m1 = out_beat.beats_m1;
  assign cpl_data.hdr      = hdr_of(out_beat.hdr);
  assign cpl_data.data     = out_beat.data;
  assign cpl_data.be       = out_beat.be;

  assign busy              = active | s1_valid | cpl_data.valid;

endmodule

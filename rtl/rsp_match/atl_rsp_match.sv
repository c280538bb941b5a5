// Response matcher on the VC 1 receive stream. A response reads its tag's
// context as it arrives, is judged by the table one cycle later, and only a
// claimed response reaches the reorder buffer, one stage after the verdict.
// Drain answers go to the health manager and everything else is dropped. The
// stream is taken at one beat per cycle except in a steal cycle of the table.
module atl_rsp_match #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    parameter int unsigned DATA_W   = atl_pkg::DATA_W
) (
    input  logic                   clk,
    input  logic                   rst_n,
           atl_msg_if.sink         rx,
           atl_rsp_if.matcher      rsp,
           atl_rob_data_if.matcher rob_data,
           atl_cpl_if.source       cpl,
           atl_strike_if.matcher   strike,
           atl_drain_if.matcher    drain,
    output atl_pkg::atl_evt_t      evt
);

  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned TOKEN_W = TAG_W + 1;
  localparam int unsigned DEST_W = $clog2(NUM_DEST);
  localparam int unsigned LEN_W = atl_pkg::LEN_W;
  localparam int unsigned HDR_TAG_W = atl_pkg::HDR_TAG_W;

  typedef enum logic [1:0] {
    KIND_RESPONSE,
    KIND_ANSWER,
    KIND_OTHER
  } kind_e;

  // Stage 0: message decode and context read
  logic  accept;
  logic  tag_in_range;
  kind_e in_kind;

  /* verilator lint_off UNUSEDSIGNAL */
  // The stream is VC 1 only, beats are whole, and request fields of the header are not needed
  logic  unused_rx;
  assign unused_rx = ^{rx.vc, rx.be, rx.hdr.addr, rx.hdr.reserved, rx.hdr.prot, rx.hdr.tclass,
                       rx.hdr.dst};
  /* verilator lint_on UNUSEDSIGNAL */

  assign rx.ready = rst_n && !rsp.ctx_steal;
  assign accept = rx.valid && rx.ready;

  if (TAG_W < HDR_TAG_W) begin : g_range
    assign tag_in_range = (rx.hdr.tag[HDR_TAG_W-1:TAG_W] == '0);
  end else begin : g_full
    assign tag_in_range = 1'b1;
  end

  always_comb begin
    unique case (rx.hdr.mtype)
      atl_pkg::MSG_RD_RSP, atl_pkg::MSG_WR_RSP: begin
        in_kind = tag_in_range ? KIND_RESPONSE : KIND_OTHER;
      end
      atl_pkg::MSG_DRAIN_ANSWER: begin
        in_kind = (rx.beats_m1 == '0) ? KIND_ANSWER : KIND_OTHER;
      end
      default: begin
        in_kind = KIND_OTHER;
      end
    endcase
  end

  assign rsp.ctx_rd_en  = accept && rx.sop && (in_kind == KIND_RESPONSE);
  assign rsp.ctx_rd_tag = TAG_W'(rx.hdr.tag);

  // Stage 1: verdict from the table
  logic                                          s1_valid_q;
  logic                                          s1_sop_q;
  logic                                          s1_eop_q;
  kind_e                                         s1_kind_q;
  logic                 [             LEN_W-1:0] s1_beats_m1_q;
  atl_pkg::msg_type_e                            s1_type_q;
  logic                 [             TAG_W-1:0] s1_tag_q;
  logic                 [    atl_pkg::GEN_W-1:0] s1_gen_q;
  logic                 [atl_pkg::SESSION_W-1:0] s1_session_q;
  logic                 [   atl_pkg::NODE_W-1:0] s1_src_q;
  logic                 [             LEN_W-1:0] s1_len_q;
  atl_pkg::rsp_status_e                          s1_status_q;
  logic                 [ atl_pkg::MARKER_W-1:0] s1_marker_q;
  logic                 [            DATA_W-1:0] s1_data_q;
  logic                 [             LEN_W-1:0] s1_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (accept || s1_valid_q) begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_sop_q  <= rx.sop;
      s1_eop_q  <= rx.eop;
      s1_data_q <= rx.data;
      s1_beat_q <= rx.sop ? '0 : s1_beat_q + 1'b1;
    end
    if (accept && rx.sop) begin
      s1_kind_q     <= in_kind;
      s1_beats_m1_q <= rx.beats_m1;
      s1_type_q     <= rx.hdr.mtype;
      s1_tag_q      <= TAG_W'(rx.hdr.tag);
      s1_gen_q      <= rx.hdr.gen;
      s1_session_q  <= rx.hdr.session;
      s1_src_q      <= rx.hdr.src;
      s1_len_q      <= rx.hdr.len;
      s1_status_q   <= rx.hdr.status;
      s1_marker_q   <= rx.hdr.marker;
    end
  end

  // Type, length and source against the context
  /* verilator lint_off UNUSEDSIGNAL */
  // Only type, length and destination of the context are checked here
  atl_pkg::atl_ctx_t ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              is_read;
  logic              read_okay;
  logic              fits;

  assign ctx       = rsp.ctx_rd_data;
  assign is_read   = (s1_type_q == atl_pkg::MSG_RD_RSP);
  assign read_okay = is_read && (s1_status_q == atl_pkg::RSP_OKAY);

  always_comb begin
    if (is_read) begin
      if (read_okay) begin
        fits = !ctx.write && (s1_len_q == ctx.len) && (s1_beats_m1_q == ctx.len);
      end else begin
        fits = !ctx.write && (s1_beats_m1_q == '0);
      end
    end else begin
      fits = ctx.write && (s1_beats_m1_q == '0);
    end
  end

  assign rsp.evt_valid     = s1_valid_q && s1_sop_q && (s1_kind_q == KIND_RESPONSE);
  assign rsp.evt_tag       = s1_tag_q;
  assign rsp.evt_gen       = s1_gen_q;
  assign rsp.evt_session   = s1_session_q;
  assign rsp.evt_src_match = (s1_src_q == atl_pkg::NODE_W'(ctx.dest));
  assign rsp.evt_fits      = fits;

  // The verdict of the first beat covers the rest of the message
  logic claim_now;
  logic claim_q;
  logic claim;

  assign claim_now = rsp.evt_valid && (rsp.verdict == atl_pkg::VERDICT_CLAIM);
  assign claim     = s1_sop_q ? claim_now : claim_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_q <= 1'b0;
    end else if (s1_valid_q && s1_sop_q) begin
      claim_q <= claim_now;
    end
  end

  atl_pkg::err_code_e code;

  always_comb begin
    unique case (s1_status_q)
      atl_pkg::RSP_SLVERR:  code = atl_pkg::ERR_REMOTE_SLVERR;
      atl_pkg::RSP_DECERR:  code = atl_pkg::ERR_REMOTE_DECERR;
      atl_pkg::RSP_TIMEOUT: code = atl_pkg::ERR_REMOTE_TIMEOUT;
      default:              code = atl_pkg::ERR_NONE;
    endcase
  end

  // Stage 2: reorder buffer, completion, strike clear and drain answer
  logic                            data_valid_q;
  logic                            cpl_valid_q;
  logic                            clear_valid_q;
  logic                            answer_valid_q;
  logic               [ TAG_W-1:0] out_tag_q;
  logic               [ LEN_W-1:0] out_beat_q;
  logic               [DATA_W-1:0] out_data_q;
  atl_pkg::err_code_e              out_code_q;
  logic               [DEST_W-1:0] clear_dest_q;
  logic                            beat_out;
  logic                            first_out;

  assign beat_out  = s1_valid_q && claim && read_okay;
  assign first_out = s1_valid_q && s1_sop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid_q   <= 1'b0;
      cpl_valid_q    <= 1'b0;
      clear_valid_q  <= 1'b0;
      answer_valid_q <= 1'b0;
    end else if (s1_valid_q || data_valid_q || cpl_valid_q || clear_valid_q || answer_valid_q) begin
      data_valid_q   <= beat_out;
      cpl_valid_q    <= s1_valid_q && s1_eop_q && claim;
      clear_valid_q  <= first_out && claim_now;
      answer_valid_q <= first_out && (s1_kind_q == KIND_ANSWER);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_out) begin
      out_data_q <= s1_data_q;
      out_beat_q <= s1_beat_q;
    end
    if (s1_valid_q && claim) begin
      out_tag_q  <= s1_tag_q;
      out_code_q <= code;
    end
    if (first_out && claim_now) begin
      clear_dest_q <= DEST_W'(ctx.dest);
    end
  end

  assign rob_data.valid      = data_valid_q;
  assign rob_data.tag        = out_tag_q;
  assign rob_data.beat       = out_beat_q;
  assign rob_data.data       = out_data_q;

  assign cpl.valid           = cpl_valid_q;
  assign cpl.token           = TOKEN_W'(out_tag_q);
  assign cpl.code            = out_code_q;
  assign cpl.priority_return = 1'b0;

  assign strike.clear_valid  = clear_valid_q;
  assign strike.clear_dest   = clear_dest_q;

  // Drain answer fields
  logic [atl_pkg::NODE_W-1:0]    answer_src_q;
  logic [atl_pkg::MARKER_W-1:0]  answer_num_q;
  logic [atl_pkg::SESSION_W-1:0] answer_session_q;

  always_ff @(posedge clk) begin
    if (first_out && (s1_kind_q == KIND_ANSWER)) begin
      answer_src_q     <= s1_src_q;
      answer_num_q     <= s1_marker_q;
      answer_session_q <= s1_session_q;
    end
  end

  assign drain.answer_valid   = answer_valid_q;
  assign drain.answer_src     = answer_src_q;
  assign drain.answer_num     = answer_num_q;
  assign drain.answer_session = answer_session_q;

  // Verdict counts
  logic [4:0] count_q;
  logic [4:0] count_d;

  always_comb begin
    count_d = '0;
    if (rsp.evt_valid) begin
      unique case (rsp.verdict)
        atl_pkg::VERDICT_CLAIM:     count_d[0] = 1'b1;
        atl_pkg::VERDICT_LATE:      count_d[1] = 1'b1;
        atl_pkg::VERDICT_STALE:     count_d[2] = 1'b1;
        atl_pkg::VERDICT_DUPLICATE: count_d[3] = 1'b1;
        default:                    count_d[4] = 1'b1;
      endcase
    end else if (first_out && (s1_kind_q == KIND_OTHER)) begin
      count_d[4] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if ((|count_d) || (|count_q)) begin
      count_q <= count_d;
    end
  end

  always_comb begin
    evt               = '0;
    evt.rsp_claimed   = count_q[0];
    evt.rsp_late      = count_q[1];
    evt.rsp_stale     = count_q[2];
    evt.rsp_duplicate = count_q[3];
    evt.rsp_malformed = count_q[4];
  end

endmodule

// APB4 register block: configuration, ingress tables, health commands, event
// counters, error log and interrupt. PREADY, PSLVERR and PRDATA come from flops,
// so every access takes one wait state, in which we decode it, do its write and
// register its read data. Table accesses and a health command issued while the
// previous one is busy wait longer, until the unit behind them answers. Apart from
// PREADY, PSLVERR and irq, every flop is enabled only by an access, an event or a
// log push.
module atl_regs #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    localparam int unsigned TAG_COUNT_W = $clog2(NUM_TAGS + 1),
    localparam int unsigned DEST_W = $clog2(NUM_DEST)
) (
    input logic clk,
    input logic rst_n,
    input logic port_en,

    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    // Byte lanes are selected by PSTRB alone and every access is allowed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    output atl_pkg::atl_cfg_t cfg,

    atl_tbl_if.regs        tbl,
    atl_hcmd_if.regs       hcmd,
    atl_tagstate_if.client tagstate,

    input logic [TAG_COUNT_W-1:0] tags_free,
    input logic [TAG_COUNT_W-1:0] tags_quarantined,

    atl_log_if.regs log_ort,
    atl_log_if.regs log_health,
    input logic [1:0] log_lost_ort,

    input atl_pkg::atl_evt_t evt_ingress,
    input atl_pkg::atl_evt_t evt_ort,
    input atl_pkg::atl_evt_t evt_match,
    input atl_pkg::atl_evt_t evt_timeout,
    input atl_pkg::atl_evt_t evt_health,
    input atl_pkg::atl_evt_t evt_link,
    input atl_pkg::atl_evt_t evt_completer,
    input logic              drain_dropped,

    output logic irq
);

  import atl_pkg::*;

  // Register offsets
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_PARAMS = 12'h004;
  localparam logic [11:0] ADDR_SESSION = 12'h010;
  localparam logic [11:0] ADDR_WINDOW_SHIFT = 12'h014;
  localparam logic [11:0] ADDR_APERTURE_LO = 12'h018;
  localparam logic [11:0] ADDR_APERTURE_HI = 12'h01C;
  localparam logic [11:0] ADDR_TIMEBASE_DIV = 12'h020;
  localparam logic [11:0] ADDR_HEALTH_THRESH = 12'h024;
  localparam logic [11:0] ADDR_DRAIN_TIMEOUT = 12'h028;
  localparam logic [11:0] ADDR_IDLE_CYCLES = 12'h02C;
  localparam logic [11:0] ADDR_EPOCH_TICKS0 = 12'h030;
  localparam logic [11:0] ADDR_LOCAL_BASE_LO = 12'h040;
  localparam logic [11:0] ADDR_LOCAL_BASE_HI = 12'h044;
  localparam logic [11:0] ADDR_LOCAL_EPOCH_TICKS = 12'h048;
  localparam logic [11:0] ADDR_STATUS = 12'h050;
  localparam logic [11:0] ADDR_TAG_COUNT = 12'h054;
  localparam logic [11:0] ADDR_INT_STATUS = 12'h060;
  localparam logic [11:0] ADDR_INT_ENABLE = 12'h064;
  localparam logic [11:0] ADDR_TBL_INDEX = 12'h070;
  localparam logic [11:0] ADDR_TBL_DATA = 12'h074;
  localparam logic [11:0] ADDR_DEST_CMD = 12'h080;
  localparam logic [11:0] ADDR_DEST_SEL = 12'h084;
  localparam logic [11:0] ADDR_DEST_STATUS = 12'h088;
  localparam logic [11:0] ADDR_LOG_STATUS = 12'h0C0;
  localparam logic [11:0] ADDR_LOG_OVERFLOW = 12'h0C4;
  localparam logic [11:0] ADDR_LOG_INFO = 12'h0C8;
  localparam logic [11:0] ADDR_LOG_DEST = 12'h0CC;
  localparam logic [11:0] ADDR_LOG_ADDR_LO = 12'h0D0;
  localparam logic [11:0] ADDR_LOG_ADDR_HI = 12'h0D4;
  localparam logic [11:0] ADDR_LOG_POP = 12'h0D8;
  localparam logic [11:0] ADDR_CNT_CLEAR = 12'h0F0;
  localparam logic [11:0] ADDR_CNT_BASE = 12'h100;

  localparam logic [31:0] ID_VALUE = 32'h4154_4C01;

  // Reset values
  localparam logic [5:0] WINDOW_SHIFT_RESET = 6'd30;
  localparam logic [15:0] TIMEBASE_DIV_RESET = 16'd1;
  localparam logic [15:0] EPOCH_TICKS_RESET = 16'd105;
  localparam logic [STRIKE_W-1:0] SUSPECT_THRESHOLD_RESET = STRIKE_W'(2);
  localparam logic [STRIKE_W-1:0] FAIL_THRESHOLD_RESET = STRIKE_W'(4);
  localparam logic [15:0] DRAIN_TIMEOUT_RESET = 16'd8400;
  localparam logic [15:0] IDLE_CYCLES_RESET = 16'd64;

  // Event counters, in atl_evt_t field order. The drain-drop pulse has a port of its
  // own, so the event struct that every unit drives stays as it is.
  localparam int unsigned NUM_COUNTERS = 20;
  localparam int unsigned INC_W = 5;
  localparam int unsigned CNT_RSP_CLAIMED = 0;
  localparam int unsigned CNT_RSP_LATE = 1;
  localparam int unsigned CNT_RSP_STALE = 2;
  localparam int unsigned CNT_RSP_DUPLICATE = 3;
  localparam int unsigned CNT_RSP_MALFORMED = 4;
  localparam int unsigned CNT_TIMEOUT_ABORT = 5;
  localparam int unsigned CNT_DEST_ABORT = 6;
  localparam int unsigned CNT_NOT_SENT = 7;
  localparam int unsigned CNT_LOCAL_UNSUPPORTED = 8;
  localparam int unsigned CNT_LOCAL_DECODE = 9;
  localparam int unsigned CNT_LOCAL_DEST_FAILED = 10;
  localparam int unsigned CNT_LOCAL_TAGS_QUARANTINED = 11;
  localparam int unsigned CNT_INBOUND_DROPPED = 12;
  localparam int unsigned CNT_CPL_LOCAL_TIMEOUT = 13;
  localparam int unsigned CNT_CPL_LATE_DROPPED = 14;
  localparam int unsigned CNT_DRAIN_TIMEOUT = 15;
  localparam int unsigned CNT_DEST_SUSPECT = 16;
  localparam int unsigned CNT_DEST_FAILED = 17;
  localparam int unsigned CNT_DRAIN_DONE = 18;
  localparam int unsigned CNT_DRAIN_DROPPED = 19;

  // Interrupt bits
  localparam int unsigned NUM_INTS = 8;
  localparam int unsigned INT_TAGS_QUARANTINED = 0;
  localparam int unsigned INT_DEST_SUSPECT = 1;
  localparam int unsigned INT_DEST_FAILED = 2;
  localparam int unsigned INT_DRAIN_DONE = 3;
  localparam int unsigned INT_DRAIN_TIMEOUT = 4;
  localparam int unsigned INT_LOG_NOT_EMPTY = 5;
  localparam int unsigned INT_LOG_OVERFLOW = 6;
  localparam int unsigned INT_MALFORMED = 7;

  localparam int unsigned LOG_DEPTH = 8;
  localparam int unsigned LOG_PTR_W = $clog2(LOG_DEPTH);
  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1);

  typedef logic [NUM_COUNTERS-1:0][1:0] evt_fields_t;
  typedef logic [NUM_COUNTERS-1:0][INC_W-1:0] evt_incs_t;

  function automatic evt_fields_t fields_of(atl_evt_t evt);
    evt_fields_t fields;
    fields[CNT_RSP_CLAIMED] = {1'b0, evt.rsp_claimed};
    fields[CNT_RSP_LATE] = {1'b0, evt.rsp_late};
    fields[CNT_RSP_STALE] = {1'b0, evt.rsp_stale};
    fields[CNT_RSP_DUPLICATE] = {1'b0, evt.rsp_duplicate};
    fields[CNT_RSP_MALFORMED] = {1'b0, evt.rsp_malformed};
    fields[CNT_TIMEOUT_ABORT] = {1'b0, evt.timeout_abort[0]} + {1'b0, evt.timeout_abort[1]};
    fields[CNT_DEST_ABORT] = {1'b0, evt.dest_abort[0]} + {1'b0, evt.dest_abort[1]};
    fields[CNT_NOT_SENT] = {1'b0, evt.not_sent[0]} + {1'b0, evt.not_sent[1]} + {1'b0, evt.not_sent[2]};
    fields[CNT_LOCAL_UNSUPPORTED] = {1'b0, evt.local_unsupported};
    fields[CNT_LOCAL_DECODE] = {1'b0, evt.local_decode};
    fields[CNT_LOCAL_DEST_FAILED] = {1'b0, evt.local_dest_failed};
    fields[CNT_LOCAL_TAGS_QUARANTINED] = {1'b0, evt.local_tags_quarantined};
    fields[CNT_INBOUND_DROPPED] = {1'b0, evt.inbound_dropped};
    fields[CNT_CPL_LOCAL_TIMEOUT] = {1'b0, evt.cpl_local_timeout};
    fields[CNT_CPL_LATE_DROPPED] = {1'b0, evt.cpl_late_dropped[0]} + {1'b0, evt.cpl_late_dropped[1]};
    fields[CNT_DRAIN_TIMEOUT] = {1'b0, evt.drain_timeout};
    fields[CNT_DEST_SUSPECT] = {1'b0, evt.dest_suspect};
    fields[CNT_DEST_FAILED] = {1'b0, evt.dest_failed};
    fields[CNT_DRAIN_DONE] = {1'b0, evt.drain_done};
    fields[CNT_DRAIN_DROPPED] = '0;
    return fields;
  endfunction

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [31:0] saturating_add(logic [31:0] value, logic [INC_W-1:0] inc);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(inc);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // APB decode
  logic [11:2] word_addr;
  logic [11:0] addr;
  logic        access;
  logic        tbl_hit;
  logic        cmd_hit;
  logic        cnt_hit;
  logic [ 4:0] cnt_index;
  logic        mapped;
  logic        respond;
  logic        complete;
  logic        write_fire;
  logic [17:0] write_strobed;

  // The address is taken in every selected cycle, so the decode starts from a
  // flop in the first access cycle. It has no reset and also loads in reset,
  // because an access held across a reset is decoded as new when the reset ends.
  // Only the word address is held, since a byte offset flop would load zero only.
  always_ff @(posedge clk) begin
    if (apb_psel) begin
      word_addr <= apb_paddr[11:2];
    end
  end

  assign addr = {word_addr, 2'b00};

  assign access = apb_psel & apb_penable;
  assign tbl_hit = (addr == ADDR_TBL_DATA);
  assign cmd_hit = (addr == ADDR_DEST_CMD);
  assign cnt_index = addr[6:2];
  assign cnt_hit = (addr[11:7] == ADDR_CNT_BASE[11:7]) && (32'(cnt_index) < NUM_COUNTERS);

  always_comb begin
    unique case (addr)
      ADDR_ID, ADDR_PARAMS, ADDR_SESSION, ADDR_WINDOW_SHIFT, ADDR_APERTURE_LO, ADDR_APERTURE_HI,
      ADDR_TIMEBASE_DIV, ADDR_HEALTH_THRESH, ADDR_DRAIN_TIMEOUT, ADDR_IDLE_CYCLES,
      ADDR_EPOCH_TICKS0, ADDR_EPOCH_TICKS0 + 12'h4, ADDR_EPOCH_TICKS0 + 12'h8,
      ADDR_EPOCH_TICKS0 + 12'hC, ADDR_LOCAL_BASE_LO, ADDR_LOCAL_BASE_HI, ADDR_LOCAL_EPOCH_TICKS,
      ADDR_STATUS, ADDR_TAG_COUNT, ADDR_INT_STATUS, ADDR_INT_ENABLE, ADDR_TBL_INDEX,
      ADDR_TBL_DATA, ADDR_DEST_CMD, ADDR_DEST_SEL, ADDR_DEST_STATUS, ADDR_LOG_STATUS,
      ADDR_LOG_OVERFLOW, ADDR_LOG_INFO, ADDR_LOG_DEST, ADDR_LOG_ADDR_LO, ADDR_LOG_ADDR_HI,
      ADDR_LOG_POP, ADDR_CNT_CLEAR:
      mapped = 1'b1;
      default: mapped = cnt_hit;
    endcase
  end

  // Wait states
  logic        tbl_pending;
  logic        tbl_done;
  logic        cmd_busy;
  logic        unit_ready;
  logic        ready_q;
  logic        error_q;
  logic [31:0] read_value;
  logic [31:0] rdata_q;

  always_comb begin
    if (mapped && tbl_hit) begin
      unit_ready = tbl_done;
    end else if (mapped && cmd_hit && apb_pwrite) begin
      unit_ready = !cmd_busy;
    end else begin
      unit_ready = 1'b1;
    end
  end

  // The write and the read sample happen in the cycle before PREADY, once,
  // because ready_q blocks a second response while the access is still held
  assign respond = access & !ready_q & unit_ready;
  assign complete = access & ready_q;
  assign write_fire = respond & mapped & apb_pwrite;
  assign write_strobed = 18'(merge_bytes('0, apb_pwdata, apb_pstrb));

  // Response flops. port_en clears them from the cycle after rst_n falls, so an
  // access still held when the reset ends is decoded again and answered as new.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      ready_q <= port_en & respond;
      error_q <= port_en & respond & !mapped;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (respond && !apb_pwrite) begin
      rdata_q <= read_value;
    end
  end

  assign apb_pready  = ready_q;
  assign apb_pslverr = error_q;
  assign apb_prdata  = rdata_q;


  // Configuration
  logic [  SESSION_W-1:0]       session_q;
  logic                         session_valid_q;
  logic [            5:0]       window_shift_q;
  logic [           63:0]       aperture_base_q;
  logic [           15:0]       timebase_div_q;
  logic [NUM_CLASSES-1:0][15:0] epoch_ticks_q;
  logic [   STRIKE_W-1:0]       suspect_threshold_q;
  logic [   STRIKE_W-1:0]       fail_threshold_q;
  logic [           15:0]       drain_timeout_q;
  logic [           15:0]       idle_cycles_q;
  logic [           63:0]       local_base_q;
  logic [           15:0]       local_epoch_ticks_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      session_q <= '0;
      session_valid_q <= 1'b0;
    end else if (write_fire && (addr == ADDR_SESSION)) begin
      session_q <= SESSION_W'(merge_bytes(32'(session_q), apb_pwdata, apb_pstrb));
      session_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_shift_q <= WINDOW_SHIFT_RESET;
    end else if (write_fire && (addr == ADDR_WINDOW_SHIFT)) begin
      window_shift_q <= 6'(merge_bytes(32'(window_shift_q), apb_pwdata, apb_pstrb));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aperture_base_q[31:0] <= '0;
    end else if (write_fire && (addr == ADDR_APERTURE_LO)) begin
      aperture_base_q[31:0] <= merge_bytes(aperture_base_q[31:0], apb_pwdata, apb_pstrb);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aperture_base_q[63:32] <= '0;
    end else if (write_fire && (addr == ADDR_APERTURE_HI)) begin
      aperture_base_q[63:32] <= merge_bytes(aperture_base_q[63:32], apb_pwdata, apb_pstrb);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timebase_div_q <= TIMEBASE_DIV_RESET;
    end else if (write_fire && (addr == ADDR_TIMEBASE_DIV)) begin
      timebase_div_q <= 16'(merge_bytes(32'(timebase_div_q), apb_pwdata, apb_pstrb));
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_epoch_ticks
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        epoch_ticks_q[c] <= EPOCH_TICKS_RESET;
      end else if (write_fire && (addr == ADDR_EPOCH_TICKS0 + 12'(4 * c))) begin
        epoch_ticks_q[c] <= 16'(merge_bytes(32'(epoch_ticks_q[c]), apb_pwdata, apb_pstrb));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      suspect_threshold_q <= SUSPECT_THRESHOLD_RESET;
      fail_threshold_q <= FAIL_THRESHOLD_RESET;
    end else if (write_fire && (addr == ADDR_HEALTH_THRESH)) begin
      if (apb_pstrb[0]) begin
        suspect_threshold_q <= apb_pwdata[STRIKE_W-1:0];
      end
      if (apb_pstrb[1]) begin
        fail_threshold_q <= apb_pwdata[8+:STRIKE_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_timeout_q <= DRAIN_TIMEOUT_RESET;
    end else if (write_fire && (addr == ADDR_DRAIN_TIMEOUT)) begin
      drain_timeout_q <= 16'(merge_bytes(32'(drain_timeout_q), apb_pwdata, apb_pstrb));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_cycles_q <= IDLE_CYCLES_RESET;
    end else if (write_fire && (addr == ADDR_IDLE_CYCLES)) begin
      idle_cycles_q <= 16'(merge_bytes(32'(idle_cycles_q), apb_pwdata, apb_pstrb));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_base_q[31:0] <= '0;
    end else if (write_fire && (addr == ADDR_LOCAL_BASE_LO)) begin
      local_base_q[31:0] <= merge_bytes(local_base_q[31:0], apb_pwdata, apb_pstrb);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_base_q[63:32] <= '0;
    end else if (write_fire && (addr == ADDR_LOCAL_BASE_HI)) begin
      local_base_q[63:32] <= merge_bytes(local_base_q[63:32], apb_pwdata, apb_pstrb);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_epoch_ticks_q <= EPOCH_TICKS_RESET;
    end else if (write_fire && (addr == ADDR_LOCAL_EPOCH_TICKS)) begin
      local_epoch_ticks_q <= 16'(merge_bytes(32'(local_epoch_ticks_q), apb_pwdata, apb_pstrb));
    end
  end

  always_comb begin
    cfg.aperture_base = aperture_base_q;
    cfg.window_shift = window_shift_q;
    cfg.session_valid = session_valid_q;
    cfg.session = session_q;
    cfg.timebase_div = timebase_div_q;
    cfg.epoch_ticks = epoch_ticks_q;
    cfg.suspect_threshold = suspect_threshold_q;
    cfg.fail_threshold = fail_threshold_q;
    cfg.drain_timeout_ticks = drain_timeout_q;
    cfg.idle_cycles = idle_cycles_q;
    cfg.local_base = local_base_q;
    cfg.local_epoch_ticks = local_epoch_ticks_q;
  end

  // Table access. An answer holds a class or a destination with its valid
  // bit, so only those bits are kept, and the upper answer bits are always zero.
  localparam int unsigned TBL_RDATA_W = DEST_W + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_tbl_rdata;
  assign unused_tbl_rdata = ^tbl.ack_rdata[15:TBL_RDATA_W];
  /* verilator lint_on UNUSEDSIGNAL */

  logic [            9:0] tbl_index_q;
  logic                   tbl_sel_q;
  logic                   tbl_write_q;
  logic [           15:0] tbl_wdata_q;
  logic [TBL_RDATA_W-1:0] tbl_rdata_q;
  logic                   tbl_start;

  assign tbl_start = access && tbl_hit && !tbl_pending && !tbl_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl_index_q <= '0;
      tbl_sel_q   <= 1'b0;
    end else if (write_fire && (addr == ADDR_TBL_INDEX)) begin
      tbl_index_q <= 10'(merge_bytes(32'(tbl_index_q), apb_pwdata, apb_pstrb));
      if (apb_pstrb[2]) begin
        tbl_sel_q <= apb_pwdata[16];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl_pending <= 1'b0;
      tbl_done <= 1'b0;
    end else if (tbl_start || tbl.ack || complete) begin
      tbl_pending <= tbl_start || (tbl_pending && !tbl.ack);
      tbl_done <= tbl.ack && tbl_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_start) begin
      tbl_write_q <= apb_pwrite;
      tbl_wdata_q <= write_strobed[15:0];
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_pending && tbl.ack && !tbl_write_q) begin
      tbl_rdata_q <= tbl.ack_rdata[TBL_RDATA_W-1:0];
    end
  end

  assign tbl.req_valid = tbl_pending;
  assign tbl.req_write = tbl_write_q;
  assign tbl.req_sel   = tbl_sel_q;
  assign tbl.req_index = tbl_index_q;
  assign tbl.req_wdata = tbl_wdata_q;

  // Health command and status select
  logic              cmd_valid_q;
  logic              cmd_refused_q;
  logic [DEST_W-1:0] cmd_dest_q;
  logic [       1:0] cmd_kind_q;
  logic [DEST_W-1:0] dest_sel_q;
  logic              cmd_issue;

  assign cmd_issue = write_fire && (addr == ADDR_DEST_CMD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_busy <= 1'b0;
      cmd_refused_q <= 1'b0;
    end else if (cmd_issue || cmd_valid_q || hcmd.cmd_done) begin
      cmd_valid_q <= cmd_issue;
      cmd_busy <= cmd_issue || (cmd_busy && !hcmd.cmd_done);
      cmd_refused_q <= !cmd_issue && (cmd_busy && hcmd.cmd_done ? hcmd.cmd_refused : cmd_refused_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_dest_q <= '0;
      cmd_kind_q <= '0;
    end else if (cmd_issue) begin
      cmd_dest_q <= write_strobed[DEST_W-1:0];
      cmd_kind_q <= write_strobed[17:16];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dest_sel_q <= '0;
    end else if (write_fire && (addr == ADDR_DEST_SEL)) begin
      dest_sel_q <= DEST_W'(merge_bytes(32'(dest_sel_q), apb_pwdata, apb_pstrb));
    end
  end

  assign hcmd.cmd_valid = cmd_valid_q;
  assign hcmd.cmd_kind  = health_cmd_e'(cmd_kind_q);
  assign hcmd.cmd_dest  = cmd_dest_q;
  assign hcmd.rd_dest   = dest_sel_q;

  // Event increments
  // The per-field sums are registered before the counters add them, so that a
  // late event pulse from a unit and the 32-bit saturating add never share a cycle.
  evt_incs_t inc;
  evt_incs_t inc_q;
  logic [NUM_COUNTERS-1:0] inc_seen_q;
  logic [NUM_COUNTERS-1:0] inc_nonzero;

  localparam int unsigned NUM_SOURCES = 7;
  atl_evt_t evt_sources[NUM_SOURCES];

  assign evt_sources[0] = evt_ingress;
  assign evt_sources[1] = evt_ort;
  assign evt_sources[2] = evt_match;
  assign evt_sources[3] = evt_timeout;
  assign evt_sources[4] = evt_health;
  assign evt_sources[5] = evt_link;
  assign evt_sources[6] = evt_completer;

  always_comb begin
    inc = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      evt_fields_t fields;
      fields = fields_of(evt_sources[s]);
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        inc[i] = inc[i] + INC_W'(fields[i]);
      end
    end
    inc[CNT_DRAIN_DROPPED] = INC_W'(drain_dropped);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      inc_nonzero[i] = (inc[i] != '0);
    end
  end

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_inc
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inc_q[i] <= '0;
        inc_seen_q[i] <= 1'b0;
      end else if (inc_nonzero[i] || inc_seen_q[i]) begin
        inc_q[i] <= inc[i];
        inc_seen_q[i] <= inc_nonzero[i];
      end
    end
  end

  // Counters
  logic                          cnt_clear;
  logic [NUM_COUNTERS-1:0][31:0] cnt_q;

  assign cnt_clear = write_fire && (addr == ADDR_CNT_CLEAR);

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cnt_q[i] <= '0;
      end else if (cnt_clear) begin
        cnt_q[i] <= 32'(inc_q[i]);
      end else if (inc_seen_q[i]) begin
        cnt_q[i] <= saturating_add(cnt_q[i], inc_q[i]);
      end
    end
  end

  // Error log
  atl_log_t                   log_mem        [LOG_DEPTH];
  logic     [  LOG_PTR_W-1:0] log_wr_ptr;
  logic     [  LOG_PTR_W-1:0] log_rd_ptr;
  logic     [LOG_COUNT_W-1:0] log_count;
  logic     [LOG_COUNT_W-1:0] log_space;
  logic                       push_ort;
  logic                       push_health;
  logic     [  LOG_PTR_W-1:0] health_slot;
  logic                       log_pop;
  logic     [            2:0] log_drops;
  logic     [            2:0] log_drops_q;
  logic     [           31:0] log_overflow_q;
  logic                       log_change;
  logic     [LOG_COUNT_W-1:0] log_count_next;
  atl_log_t                   log_head;

  // Both sources can push in one cycle, the ort record first. A pop in the
  // same cycle does not make room, to keep the full check off the APB decode.
  assign log_space = LOG_COUNT_W'(LOG_DEPTH) - log_count;
  assign push_ort = log_ort.valid && (log_space != '0);
  assign push_health = log_health.valid && (log_space > LOG_COUNT_W'(push_ort));
  assign health_slot = log_wr_ptr + LOG_PTR_W'(push_ort);
  assign log_pop = write_fire && (addr == ADDR_LOG_POP) && (log_count != '0);
  assign log_drops = 3'(log_ort.valid && !push_ort) + 3'(log_health.valid && !push_health)
                   + 3'(log_lost_ort[0]) + 3'(log_lost_ort[1]);
  assign log_change = push_ort || push_health || log_pop;
  assign log_count_next = log_count + LOG_COUNT_W'(push_ort) + LOG_COUNT_W'(push_health)
                        - LOG_COUNT_W'(log_pop);

  for (genvar e = 0; e < LOG_DEPTH; e++) begin : g_log_entry
    always_ff @(posedge clk) begin
      if (push_ort && (log_wr_ptr == LOG_PTR_W'(e))) begin
        log_mem[e] <= log_ort.rec;
      end else if (push_health && (health_slot == LOG_PTR_W'(e))) begin
        log_mem[e] <= log_health.rec;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_wr_ptr <= '0;
      log_rd_ptr <= '0;
      log_count  <= '0;
    end else if (log_change) begin
      log_wr_ptr <= log_wr_ptr + LOG_PTR_W'(push_ort) + LOG_PTR_W'(push_health);
      log_rd_ptr <= log_rd_ptr + LOG_PTR_W'(log_pop);
      log_count  <= log_count_next;
    end
  end

  // Drops are counted a cycle late, because the table's lost flags arrive
  // late in the cycle and the saturating add does not fit behind them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_drops_q <= '0;
    end else if ((log_drops != '0) || (log_drops_q != '0)) begin
      log_drops_q <= log_drops;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_overflow_q <= '0;
    end else if (cnt_clear) begin
      log_overflow_q <= 32'(log_drops_q);
    end else if (log_drops_q != '0) begin
      log_overflow_q <= saturating_add(log_overflow_q, INC_W'(log_drops_q));
    end
  end

  always_comb begin
    log_head = log_mem[log_rd_ptr];
    if (log_count == '0) begin
      log_head = '0;
    end
  end

  // Interrupts
  logic [NUM_INTS-1:0] int_status_q;
  logic [NUM_INTS-1:0] int_enable_q;
  logic [NUM_INTS-1:0] int_set;
  logic [NUM_INTS-1:0] int_clear;
  logic [NUM_INTS-1:0] int_status_next;
  logic [NUM_INTS-1:0] int_enable_next;
  logic                int_enable_write;
  logic                irq_q;

  always_comb begin
    int_set = '0;
    int_set[INT_TAGS_QUARANTINED] = inc_seen_q[CNT_LOCAL_TAGS_QUARANTINED];
    int_set[INT_DEST_SUSPECT] = inc_seen_q[CNT_DEST_SUSPECT];
    int_set[INT_DEST_FAILED] = inc_seen_q[CNT_DEST_FAILED];
    int_set[INT_DRAIN_DONE] = inc_seen_q[CNT_DRAIN_DONE];
    int_set[INT_DRAIN_TIMEOUT] = inc_seen_q[CNT_DRAIN_TIMEOUT];
    int_set[INT_LOG_OVERFLOW] = (log_drops_q != '0);
    int_set[INT_MALFORMED] = inc_seen_q[CNT_RSP_MALFORMED];

    int_clear = '0;
    if (write_fire && (addr == ADDR_INT_STATUS)) begin
      int_clear = write_strobed[NUM_INTS-1:0];
    end

    // LOG_NOT_EMPTY follows the log level and ignores write-one-to-clear
    int_set[INT_LOG_NOT_EMPTY]   = log_change && (log_count_next != '0);
    int_clear[INT_LOG_NOT_EMPTY] = log_change && (log_count_next == '0);
  end

  assign int_enable_write = write_fire && (addr == ADDR_INT_ENABLE);

  always_comb begin
    for (int b = 0; b < NUM_INTS; b++) begin
      int_status_next[b] = (int_set[b] || int_clear[b]) ? int_set[b] : int_status_q[b];
    end
    int_enable_next = int_enable_q;
    if (int_enable_write) begin
      int_enable_next = NUM_INTS'(merge_bytes(32'(int_enable_q), apb_pwdata, apb_pstrb));
    end
  end

  for (genvar b = 0; b < NUM_INTS; b++) begin : g_int
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        int_status_q[b] <= 1'b0;
      end else if (int_set[b] || int_clear[b]) begin
        int_status_q[b] <= int_status_next[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_enable_q <= '0;
    end else if (int_enable_write) begin
      int_enable_q <= int_enable_next;
    end
  end

  // irq is registered from the next status and enable, so it follows them
  // in the same cycle as before. port_en holds it low through a reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= port_en & |(int_status_next & int_enable_next);
    end
  end

  assign irq = irq_q;

  // Read data
  always_comb begin
    read_value = '0;
    unique case (addr)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_PARAMS: read_value = {16'(NUM_DEST), 16'(NUM_TAGS)};
      ADDR_SESSION: read_value = {session_valid_q, 27'b0, session_q};
      ADDR_WINDOW_SHIFT: read_value = 32'(window_shift_q);
      ADDR_APERTURE_LO: read_value = aperture_base_q[31:0];
      ADDR_APERTURE_HI: read_value = aperture_base_q[63:32];
      ADDR_TIMEBASE_DIV: read_value = 32'(timebase_div_q);
      ADDR_HEALTH_THRESH: read_value = {20'b0, fail_threshold_q, 4'b0, suspect_threshold_q};
      ADDR_DRAIN_TIMEOUT: read_value = 32'(drain_timeout_q);
      ADDR_IDLE_CYCLES: read_value = 32'(idle_cycles_q);
      ADDR_EPOCH_TICKS0: read_value = 32'(epoch_ticks_q[0]);
      ADDR_EPOCH_TICKS0 + 12'h4: read_value = 32'(epoch_ticks_q[1]);
      ADDR_EPOCH_TICKS0 + 12'h8: read_value = 32'(epoch_ticks_q[2]);
      ADDR_EPOCH_TICKS0 + 12'hC: read_value = 32'(epoch_ticks_q[3]);
      ADDR_LOCAL_BASE_LO: read_value = local_base_q[31:0];
      ADDR_LOCAL_BASE_HI: read_value = local_base_q[63:32];
      ADDR_LOCAL_EPOCH_TICKS: read_value = 32'(local_epoch_ticks_q);
      ADDR_STATUS: begin
        read_value[0]   = tagstate.any_live;
        read_value[1]   = tagstate.any_quarantined;
        read_value[2]   = tagstate.any_busy;
        read_value[7:4] = hcmd.drains_busy;
        read_value[8]   = session_valid_q;
      end
      ADDR_TAG_COUNT: begin
        read_value[15:0]  = 16'(tags_free);
        read_value[31:16] = 16'(tags_quarantined);
      end
      ADDR_INT_STATUS: read_value = 32'(int_status_q);
      ADDR_INT_ENABLE: read_value = 32'(int_enable_q);
      ADDR_TBL_INDEX: read_value = {15'b0, tbl_sel_q, 6'b0, tbl_index_q};
      ADDR_TBL_DATA: read_value = 32'(tbl_rdata_q);
      ADDR_DEST_CMD: begin
        read_value[DEST_W-1:0] = cmd_dest_q;
        read_value[17:16] = cmd_kind_q;
        read_value[30] = cmd_refused_q;
        read_value[31] = cmd_busy;
      end
      ADDR_DEST_SEL: read_value = 32'(dest_sel_q);
      ADDR_DEST_STATUS: begin
        read_value[1:0] = hcmd.rd_state;
        read_value[7:4] = hcmd.rd_strikes;
        read_value[8]   = hcmd.rd_walk_busy;
      end
      ADDR_LOG_STATUS: read_value = 32'(log_count);
      ADDR_LOG_OVERFLOW: read_value = log_overflow_q;
      ADDR_LOG_INFO: begin
        read_value[3:0] = log_head.code;
        read_value[7:4] = log_head.gen;
        read_value[8+:TAG_W] = log_head.tag;
        read_value[31:24] = log_head.id;
      end
      ADDR_LOG_DEST: read_value = 32'(log_head.dest);
      ADDR_LOG_ADDR_LO: read_value = log_head.addr[31:0];
      ADDR_LOG_ADDR_HI: read_value = log_head.addr[63:32];
      default: begin
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          if (cnt_hit && (cnt_index == 5'(i))) begin
            read_value = cnt_q[i];
          end
        end
      end
    endcase
  end

endmodule

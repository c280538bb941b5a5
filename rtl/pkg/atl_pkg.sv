// Shared widths, message header, enums and configuration of Ashtabula-TL
package atl_pkg;

  // Block sizes
  localparam int unsigned NUM_TAGS = 512;
  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned GEN_W = 4;
  localparam int unsigned NUM_LOCAL_TOKENS = NUM_TAGS / 8;
  localparam int unsigned NUM_TOKENS = NUM_TAGS + NUM_LOCAL_TOKENS;
  localparam int unsigned TOKEN_W = TAG_W + 1;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned ERR_W = 4;
  localparam int unsigned NUM_DEST = 1024;
  localparam int unsigned DEST_W = $clog2(NUM_DEST);
  localparam int unsigned NODE_W = 10;
  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned MAX_BEATS = 4;
  localparam int unsigned LEN_W = 2;
  localparam int unsigned SESSION_W = 4;
  localparam int unsigned EPOCH_W = 6;
  localparam int unsigned NUM_DRAINS = 4;
  localparam int unsigned MARKER_W = 2;
  localparam int unsigned NUM_SLOTS = 512;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned STRIKE_W = 4;
  localparam int unsigned NUM_CPL_SLOTS = 256;
  localparam int unsigned NUM_VC = 2;
  localparam int unsigned CREDIT_INC_W = 2;

  // Link message
  localparam int unsigned HDR_W = 128;
  localparam int unsigned HDR_ADDR_W = 64;
  localparam int unsigned HDR_RESERVED_W = 13;
  localparam int unsigned PROT_W = 3;
  localparam int unsigned STATUS_W = 2;
  localparam int unsigned HDR_TAG_W = 9;
  localparam int unsigned MSG_TYPE_W = 3;
  localparam int unsigned BEAT_W = HDR_W + DATA_W + STRB_W;
  localparam int unsigned VC_REQ = 0;
  localparam int unsigned VC_RSP = 1;

  typedef enum logic [MSG_TYPE_W-1:0] {
    MSG_RD_REQ = 3'd0,
    MSG_WR_REQ = 3'd1,
    MSG_DRAIN_MARKER = 3'd2,
    MSG_RD_RSP = 3'd4,
    MSG_WR_RSP = 3'd5,
    MSG_DRAIN_ANSWER = 3'd6
  } msg_type_e;

  typedef enum logic [STATUS_W-1:0] {
    RSP_OKAY = 2'd0,
    RSP_SLVERR = 2'd1,
    RSP_DECERR = 2'd2,
    RSP_TIMEOUT = 2'd3
  } rsp_status_e;

  // Bit positions are fixed by the interface specification, section Message header
  typedef struct packed {
    logic [HDR_ADDR_W-1:0]     addr;      // 127:64
    logic [HDR_RESERVED_W-1:0] reserved;  // 63:51
    logic [PROT_W-1:0]         prot;      // 50:48
    logic [MARKER_W-1:0]       marker;    // 47:46
    rsp_status_e               status;    // 45:44
    logic [LEN_W-1:0]          len;       // 43:42, beats minus one
    logic [CLASS_W-1:0]        tclass;    // 41:40
    logic [NODE_W-1:0]         dst;       // 39:30
    logic [NODE_W-1:0]         src;       // 29:20
    logic [SESSION_W-1:0]      session;   // 19:16
    logic [GEN_W-1:0]          gen;       // 15:12
    logic [HDR_TAG_W-1:0]      tag;       // 11:3
    msg_type_e                 mtype;     // 2:0
  } atl_hdr_t;

  // Header fields kept by every unit that stores or rebuilds a header. Each
  // unit keeps the type and the other fields it needs beside them, because a
  // field that it only ever sets to a constant would become flops that
  // synthesis ties off.
  typedef struct packed {
    logic [MARKER_W-1:0]  marker;
    logic [LEN_W-1:0]     len;
    logic [NODE_W-1:0]    src;
    logic [SESSION_W-1:0] session;
    logic [GEN_W-1:0]     gen;
    logic [HDR_TAG_W-1:0] tag;
  } atl_msg_fields_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic atl_msg_fields_t unpack_msg_fields(atl_hdr_t hdr);
    atl_msg_fields_t fields;
    fields.marker  = hdr.marker;
    fields.len     = hdr.len;
    fields.src     = hdr.src;
    fields.session = hdr.session;
    fields.gen     = hdr.gen;
    fields.tag     = hdr.tag;
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The other header fields are zero
  function automatic atl_hdr_t pack_msg_fields(atl_msg_fields_t fields);
    atl_hdr_t hdr;
    hdr         = '0;
    hdr.marker  = fields.marker;
    hdr.len     = fields.len;
    hdr.src     = fields.src;
    hdr.session = fields.session;
    hdr.gen     = fields.gen;
    hdr.tag     = fields.tag;
    return hdr;
  endfunction

  typedef enum logic {
    LANE_HDR  = 1'b0,
    LANE_DATA = 1'b1
  } lane_e;

  // AXI error code on RUSER and BUSER
  typedef enum logic [ERR_W-1:0] {
    ERR_NONE = 4'd0,
    ERR_UNSUPPORTED = 4'd1,
    ERR_DECODE = 4'd2,
    ERR_DEST_FAILED = 4'd3,
    ERR_TAGS_QUARANTINED = 4'd4,
    ERR_NOT_SENT = 4'd5,
    ERR_READ_TIMEOUT = 4'd6,
    ERR_WRITE_UNKNOWN = 4'd7,
    ERR_DEST_ABORT_READ = 4'd8,
    ERR_DEST_ABORT_WRITE_UNKNOWN = 4'd9,
    ERR_REMOTE_SLVERR = 4'd10,
    ERR_REMOTE_DECERR = 4'd11,
    ERR_REMOTE_TIMEOUT = 4'd12
  } err_code_e;

  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;

  function automatic logic [1:0] axi_resp_of(err_code_e code);
    unique case (code)
      ERR_NONE: return AXI_OKAY;
      ERR_DECODE, ERR_REMOTE_DECERR: return AXI_DECERR;
      default: return AXI_SLVERR;
    endcase
  endfunction

  // Tag and destination state
  typedef enum logic [2:0] {
    LINK_FREE = 3'd0,
    LINK_PENDING = 3'd1,
    LINK_OUTSTANDING = 3'd2,
    LINK_QUARANTINED = 3'd3,
    LINK_ABORTED_UNSENT = 3'd4
  } link_state_e;

  typedef enum logic [1:0] {
    DEST_HEALTHY  = 2'd0,
    DEST_SUSPECT  = 2'd1,
    DEST_FAILED   = 2'd2,
    DEST_DRAINING = 2'd3
  } dest_state_e;

  typedef enum logic [1:0] {
    ABORT_TIMEOUT = 2'd0,
    ABORT_DEST = 2'd1,
    RELEASE_DRAIN = 2'd2
  } abort_kind_e;

  typedef enum logic {
    WALK_ABORT   = 1'b0,
    WALK_RELEASE = 1'b1
  } walk_kind_e;

  typedef enum logic [2:0] {
    VERDICT_CLAIM = 3'd0,
    VERDICT_LATE = 3'd1,
    VERDICT_STALE = 3'd2,
    VERDICT_DUPLICATE = 3'd3,
    VERDICT_MALFORMED = 3'd4
  } verdict_e;

  typedef enum logic [1:0] {
    HCMD_FORCE_FAIL = 2'd0,
    HCMD_START_DRAIN = 2'd1,
    HCMD_CLEAR = 2'd2
  } health_cmd_e;

  // Request context, written at allocation and read by the matcher
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic                write;
    logic [LEN_W-1:0]    len;
    logic [DEST_W-1:0]   dest;
    logic [CLASS_W-1:0]  tclass;
    logic [2:0]          prot;
    logic [63:0]         addr;
  } atl_ctx_t;

  // Error log record
  typedef struct packed {
    err_code_e           code;
    logic [TAG_W-1:0]    tag;
    logic [GEN_W-1:0]    gen;
    logic [DEST_W-1:0]   dest;
    logic [AXI_ID_W-1:0] id;
    logic [63:0]         addr;
  } atl_log_t;

  // Configuration from the register block
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]        aperture_base;
    logic [5:0]                   window_shift;
    logic                         session_valid;
    logic [SESSION_W-1:0]         session;
    logic [15:0]                  timebase_div;
    logic [NUM_CLASSES-1:0][15:0] epoch_ticks;
    logic [STRIKE_W-1:0]          suspect_threshold;
    logic [STRIKE_W-1:0]          fail_threshold;
    logic [15:0]                  drain_timeout_ticks;
    logic [15:0]                  idle_cycles;
    logic [AXI_ADDR_W-1:0]        local_base;
    logic [15:0]                  local_epoch_ticks;
  } atl_cfg_t;

  // Event pulses counted by the register block. A multi-bit field holds one
  // pulse per source, lowest bit first (abort lanes 0 and 1 and then the TX
  // head abort, or the completer's R and B channels).
  typedef struct packed {
    logic rsp_claimed;
    logic rsp_late;
    logic rsp_stale;
    logic rsp_duplicate;
    logic rsp_malformed;
    logic [1:0] timeout_abort;
    logic [1:0] dest_abort;
    logic [2:0] not_sent;
    logic local_unsupported;
    logic local_decode;
    logic local_dest_failed;
    logic local_tags_quarantined;
    logic inbound_dropped;
    logic cpl_local_timeout;
    logic [1:0] cpl_late_dropped;
    logic drain_timeout;
    logic dest_suspect;
    logic dest_failed;
    logic drain_done;
  } atl_evt_t;

  // Registered reset copies, one per unit
  typedef enum int unsigned {
    RST_INGRESS,
    RST_ORT,
    RST_MATCH,
    RST_ROB,
    RST_TIMEOUT,
    RST_HEALTH,
    RST_LINK,
    RST_REGS,
    RST_COMPLETER,
    RST_COPIES
  } rst_copy_e;

endpackage

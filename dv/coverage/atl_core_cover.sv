// Cover points of the verification plan, bound to the shared core
module atl_core_cover #(
    localparam int unsigned TAG_W = $clog2(atl_pkg::NUM_TAGS),
    localparam int unsigned TAG_COUNT_W = $clog2(atl_pkg::NUM_TAGS + 1)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 rsp_valid,
    input logic               [      TAG_W-1:0] rsp_tag,
    input logic                                 abort_read_valid,
    input logic               [      TAG_W-1:0] abort_read_tag,
    input atl_pkg::abort_kind_e                 abort_read_kind,
    input logic                                 abort_write_valid,
    input logic               [      TAG_W-1:0] abort_write_tag,
    input atl_pkg::abort_kind_e                 abort_write_kind,
    input logic                                 cpl_read_valid,
    input atl_pkg::err_code_e                   cpl_read_code,
    input logic                                 cpl_write_valid,
    input atl_pkg::err_code_e                   cpl_write_code,
    input logic                                 drain_busy,
    input logic               [TAG_COUNT_W-1:0] tags_free,
    input logic               [TAG_COUNT_W-1:0] tags_quarantined,
    input logic                                 lp_req,
    input logic                                 lp_ack,
    input logic                                 rsp_late,
    input logic                                 rsp_stale,
    input logic                                 rsp_duplicate,
    input logic                                 rsp_malformed,
    input logic                                 dest_suspect,
    input logic                                 dest_failed,
    input logic                                 drain_done,
    input logic                                 drain_timeout,
    input logic                                 local_timeout,
    input logic                                 local_late_dropped
);
  import atl_pkg::*;

  logic timeout_read;
  logic timeout_write;
  logic write_unknown;

  assign timeout_read  = abort_read_valid && (abort_read_kind == ABORT_TIMEOUT);
  assign timeout_write = abort_write_valid && (abort_write_kind == ABORT_TIMEOUT);
  assign write_unknown = (cpl_read_valid && (cpl_read_code == ERR_WRITE_UNKNOWN)) ||
                         (cpl_write_valid && (cpl_write_code == ERR_WRITE_UNKNOWN));

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // Corner cases
  c_response_meets_timeout :
  cover property (rsp_valid && ((timeout_read && (abort_read_tag == rsp_tag)) ||
                                (timeout_write && (abort_write_tag == rsp_tag))));
  c_late_response :
  cover property (rsp_late);
  c_write_unknown :
  cover property (write_unknown);
  c_late_response_in_drain :
  cover property (drain_busy && rsp_late);

  // Tags
  c_all_tags_outstanding :
  cover property (tags_free == '0);
  c_all_tags_quarantined :
  cover property (tags_quarantined == TAG_COUNT_W'(NUM_TAGS));

  // Dropped responses
  c_stale_response :
  cover property (rsp_stale);
  c_duplicate_response :
  cover property (rsp_duplicate);
  c_malformed_response :
  cover property (rsp_malformed);

  // Destination health
  c_dest_suspect :
  cover property (dest_suspect);
  c_dest_failed :
  cover property (dest_failed);
  c_drain_done :
  cover property (drain_done);
  c_drain_timeout :
  cover property (drain_timeout);

  // Completer and power
  c_completer_local_timeout :
  cover property (local_timeout);
  c_completer_late_dropped :
  cover property (local_late_dropped);
  c_low_power :
  cover property (lp_req && lp_ack);

endmodule

// The core has no rst_n of its own, so the cover points wait for every
// unit's copy of the reset
bind atl_core atl_core_cover u_core_cover (
    .clk               (clk),
    .rst_n             (&rst_copy_n),
    .rsp_valid         (rsp.evt_valid),
    .rsp_tag           (rsp.evt_tag),
    .abort_read_valid  (abort_read.valid),
    .abort_read_tag    (abort_read.tag),
    .abort_read_kind   (abort_read.kind),
    .abort_write_valid (abort_write.valid),
    .abort_write_tag   (abort_write.tag),
    .abort_write_kind  (abort_write.kind),
    .cpl_read_valid    (cpl_read.valid),
    .cpl_read_code     (cpl_read.code),
    .cpl_write_valid   (cpl_write.valid),
    .cpl_write_code    (cpl_write.code),
    .drain_busy        (pwr.drain_busy),
    .tags_free         (tags_free),
    .tags_quarantined  (tags_quarantined),
    .lp_req            (lp_req),
    .lp_ack            (lp_ack),
    .rsp_late          (evt_match.rsp_late),
    .rsp_stale         (evt_match.rsp_stale),
    .rsp_duplicate     (evt_match.rsp_duplicate),
    .rsp_malformed     (evt_match.rsp_malformed),
    .dest_suspect      (evt_health.dest_suspect),
    .dest_failed       (evt_health.dest_failed),
    .drain_done        (evt_health.drain_done),
    .drain_timeout     (evt_health.drain_timeout),
    .local_timeout     (evt_completer.cpl_local_timeout),
    .local_late_dropped(|evt_completer.cpl_late_dropped)
);

// Request-queue head against the table: send grant, discard, head abort
interface atl_tx_if #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS
);
  localparam int unsigned TAG_W = $clog2(NUM_TAGS);

  // req_valid is raised for every link request at the head. req_send says that it could
  // launch in this cycle (lane ready, session valid, no low-power block), which only the
  // grant needs, so an aborted head is discarded without credit.
  logic              req_valid;
  logic              req_send;
  logic              req_abort;
  logic [TAG_W-1:0]  req_tag;

  // Combinational answers, applied by the table in the same cycle
  logic              grant;
  logic              discard;

  modport ingress(output req_valid, req_send, req_abort, req_tag, input grant, discard);
  modport ort(input req_valid, req_send, req_abort, req_tag, output grant, discard);
  modport monitor(input req_valid, req_send, req_abort, req_tag, grant, discard);
endinterface

// Request-queue head against the table: send grant, discard, head abort
interface atl_tx_if #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS
);
  localparam int unsigned TAG_W = $clog2(NUM_TAGS);

  // req_valid is raised only in a cycle where the head can launch (send) or must be aborted
  logic              req_valid;
  logic              req_abort;
  logic [TAG_W-1:0]  req_tag;

  // Combinational answers, applied by the table in the same cycle
  logic              grant;
  logic              discard;

  modport ingress(output req_valid, req_abort, req_tag, input grant, discard);
  modport ort(input req_valid, req_abort, req_tag, output grant, discard);
  modport monitor(input req_valid, req_abort, req_tag, grant, discard);
endinterface

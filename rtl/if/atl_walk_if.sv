// Destination walks requested by the health manager and run by the sweep
interface atl_walk_if #(
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST
);
  localparam int unsigned DEST_W = $clog2(NUM_DEST);

  // Always accepted: the sweep keeps a pending flag per destination and kind
  logic                    req_valid;
  logic [DEST_W-1:0]       req_dest;
  atl_pkg::walk_kind_e     req_kind;

  logic                    done_valid;
  logic [DEST_W-1:0]       done_dest;
  atl_pkg::walk_kind_e     done_kind;

  modport health(output req_valid, req_dest, req_kind, input done_valid, done_dest, done_kind);
  modport timer(input req_valid, req_dest, req_kind, output done_valid, done_dest, done_kind);
endinterface

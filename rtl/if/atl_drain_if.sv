// Drain markers into the request queue and their answers from the matcher
interface atl_drain_if #(
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST
);
  localparam int unsigned DEST_W = $clog2(NUM_DEST);

  logic                           marker_valid;
  logic                           marker_ready;
  logic [DEST_W-1:0]              marker_dest;
  logic [atl_pkg::MARKER_W-1:0]   marker_num;

  logic                           answer_valid;
  logic [atl_pkg::NODE_W-1:0]     answer_src;
  logic [atl_pkg::MARKER_W-1:0]   answer_num;
  logic [atl_pkg::SESSION_W-1:0]  answer_session;

  modport health(
      output marker_valid, marker_dest, marker_num, input marker_ready,
      input answer_valid, answer_src, answer_num, answer_session
  );
  modport ingress(input marker_valid, marker_dest, marker_num, output marker_ready);
  modport matcher(output answer_valid, answer_src, answer_num, answer_session);
endinterface

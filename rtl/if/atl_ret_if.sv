// Return done: the last R beat or the B response of a link token was accepted on AXI
interface atl_ret_if #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS
);
  localparam int unsigned TAG_W = $clog2(NUM_TAGS);

  logic              valid;
  logic [TAG_W-1:0]  tag;

  modport rob(output valid, tag);
  modport ort(input valid, tag);
endinterface

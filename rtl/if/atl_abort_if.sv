// One emission lane of the timeout engine into the table
interface atl_abort_if #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST
);
  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned DEST_W = $clog2(NUM_DEST);

  logic                        valid;
  logic [TAG_W-1:0]            tag;
  atl_pkg::abort_kind_e        kind;
  logic                        write;
  logic [atl_pkg::LEN_W-1:0]   len;
  logic [DEST_W-1:0]           dest;

  // The event took effect; a dropped event has no side effects
  logic                        accepted;

  modport timer(output valid, tag, kind, write, len, dest, input accepted);
  modport ort(input valid, tag, kind, write, len, dest, output accepted);
  modport monitor(input valid, tag, kind, write, len, dest, accepted);
endinterface

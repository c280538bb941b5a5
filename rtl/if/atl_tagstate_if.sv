// Per-tag state vectors exported by the table
interface atl_tagstate_if #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS
);
  // live: PENDING or OUTSTANDING; quarantined: QUARANTINED
  logic [NUM_TAGS-1:0]  live;
  logic [NUM_TAGS-1:0]  quarantined;
  logic                 any_live;
  logic                 any_quarantined;
  logic                 any_busy;

  modport ort(output live, quarantined, any_live, any_quarantined, any_busy);
  modport client(input live, quarantined, any_live, any_quarantined, any_busy);
endinterface

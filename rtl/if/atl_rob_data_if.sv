// Read data beats from the matcher into the reorder buffer
interface atl_rob_data_if #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned DATA_W = atl_pkg::DATA_W
);
  localparam int unsigned TAG_W = $clog2(NUM_TAGS);

  // Beat number beat of the read on tag; the buffer takes a data slot for it
  logic                        valid;
  logic [TAG_W-1:0]            tag;
  logic [atl_pkg::LEN_W-1:0]   beat;
  logic [DATA_W-1:0]           data;

  modport matcher(output valid, tag, beat, data);
  modport rob(input valid, tag, beat, data);
endinterface

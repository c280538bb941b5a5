// Ingress allocation into the reorder buffer: token, ID list append, read-beat reservation
interface atl_rob_alloc_if #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W
);
  localparam int unsigned TOKEN_W = $clog2(NUM_TAGS) + 1;
  localparam int unsigned SLOT_CNT_W = $clog2(NUM_TAGS) + 1;

  // Free local token, valid whenever one can be taken this cycle
  logic                        local_valid;
  logic [TOKEN_W-1:0]          local_token;

  // Unreserved read data slots
  logic [SLOT_CNT_W-1:0]       rsv_avail;

  // Append to the ID's list; a local token pops the local free list,
  // reserve takes len+1 read slots for a link read
  logic                        append_valid;
  logic [TOKEN_W-1:0]          append_token;
  logic [ID_W-1:0]             append_id;
  logic                        append_write;
  logic [atl_pkg::LEN_W-1:0]   append_len;
  logic                        append_reserve;
  // AxLEN as received, so that an unsupported read can return AxLEN+1 beats
  logic [7:0]                  append_axi_len;  // requested by ingress

  modport ingress(
      input local_valid, local_token, rsv_avail,
      output append_valid, append_token, append_id, append_write, append_len, append_reserve,
      append_axi_len
  );
  modport rob(
      output local_valid, local_token, rsv_avail,
      input append_valid, append_token, append_id, append_write, append_len, append_reserve,
      append_axi_len
  );
endinterface

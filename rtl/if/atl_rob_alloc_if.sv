// Ingress allocation into the reorder buffer: token, ID list append, read-beat reservation
interface atl_rob_alloc_if #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W
);
  localparam int unsigned TOKEN_W = $clog2(NUM_TAGS) + 1;
  localparam int unsigned NUM_LOCAL = NUM_TAGS / 8;
  localparam int unsigned LOCAL_W = (NUM_LOCAL > 1) ? $clog2(NUM_LOCAL) : 1;

  // Append to the ID's list; a local token is one the ingress holds free,
  // reserve takes len+1 read slots for a link read
  logic                        append_valid;
  logic [TOKEN_W-1:0]          append_token;
  logic [ID_W-1:0]             append_id;
  logic                        append_write;
  logic [atl_pkg::LEN_W-1:0]   append_len;
  logic                        append_reserve;
  // AxLEN as received, so that an unsupported read can return AxLEN+1 beats
  logic [7:0]                  append_axi_len;

  // Credits back to the ingress, from flops: one read slot's reservation,
  // and the local tokens freed by the R engine (0) and the B engine (1)
  logic                        rsv_return;
  logic [1:0]                  local_return_valid;
  logic [1:0][LOCAL_W-1:0]     local_return_index;

  modport ingress(
      output append_valid, append_token, append_id, append_write, append_len, append_reserve,
      append_axi_len,
      input rsv_return, local_return_valid, local_return_index
  );
  modport rob(
      input append_valid, append_token, append_id, append_write, append_len, append_reserve,
      append_axi_len,
      output rsv_return, local_return_valid, local_return_index
  );
endinterface

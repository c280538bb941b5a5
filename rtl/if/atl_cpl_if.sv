// Completion of one token into the reorder buffer's status flops
interface atl_cpl_if #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS
);
  localparam int unsigned TOKEN_W = $clog2(NUM_TAGS) + 1;

  logic                   valid;
  logic [TOKEN_W-1:0]     token;
  atl_pkg::err_code_e     code;
  // Aborted tokens carry a deadline and are served first
  logic                   priority_return;

  modport source(output valid, token, code, priority_return);
  modport rob(input valid, token, code, priority_return);
endinterface

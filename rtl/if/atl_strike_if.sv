// Strikes from successful timeout aborts, clears from claimed responses
interface atl_strike_if #(
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST
);
  localparam int unsigned DEST_W = $clog2(NUM_DEST);

  logic [1:0]                 strike_valid;
  logic [1:0][DEST_W-1:0]     strike_dest;
  logic                       clear_valid;
  logic [DEST_W-1:0]          clear_dest;

  modport source(output strike_valid, strike_dest, clear_valid, clear_dest);
  modport ort(output strike_valid, strike_dest);
  modport matcher(output clear_valid, clear_dest);
  modport health(input strike_valid, strike_dest, clear_valid, clear_dest);
endinterface

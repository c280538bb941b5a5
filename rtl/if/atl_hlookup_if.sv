// Registered read of one destination's health state
interface atl_hlookup_if #(
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST
);
  localparam int unsigned DEST_W = $clog2(NUM_DEST);

  // state is a flop of the health manager. In each cycle it holds the state
  // that the destination presented on dest in the cycle before has now,
  // because the changes of that cycle are forwarded into it.
  logic [DEST_W-1:0]       dest;
  atl_pkg::dest_state_e    state;

  modport client(output dest, input state);
  modport health(input dest, output state);
endinterface

// Global timebase tick from the timeout engine
interface atl_tick_if;
  logic  tick;

  modport timer(output tick);
  modport client(input tick);
endinterface

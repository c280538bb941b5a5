// Idle inputs to the low-power control and its block output
interface atl_pwr_if;
  // Activity and busy indications from the units
  logic  axi_activity;
  logic  ingress_busy;
  logic  rob_busy;
  logic  drain_busy;
  logic  completer_busy;

  // Nothing is allocated or sent while lp_block is high
  logic  lp_block;

  modport ingress(output axi_activity, ingress_busy, input lp_block);
  modport rob(output rob_busy);
  modport health(output drain_busy, input lp_block);
  modport completer(output completer_busy, input lp_block);
  modport link(input axi_activity, ingress_busy, rob_busy, drain_busy, completer_busy, output lp_block);
endinterface

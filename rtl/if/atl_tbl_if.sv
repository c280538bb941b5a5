// Register access to the ingress tables (address map and class table)
interface atl_tbl_if;
  // sel 0: address map entry {valid, dest}; sel 1: class of an AXI ID
  logic          req_valid;
  logic          req_write;
  logic          req_sel;
  logic [9:0]    req_index;
  logic [15:0]   req_wdata;

  logic          ack;
  logic [15:0]   ack_rdata;

  modport regs(output req_valid, req_write, req_sel, req_index, req_wdata, input ack, ack_rdata);
  modport ingress(input req_valid, req_write, req_sel, req_index, req_wdata, output ack, ack_rdata);
endinterface

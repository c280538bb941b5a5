// Error log record into the register block
interface atl_log_if;
  logic               valid;
  atl_pkg::atl_log_t  rec;

  modport source(output valid, rec);
  modport regs(input valid, rec);
endinterface

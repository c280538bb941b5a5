rtl/common/atl_clock_gate.sv
rtl/common/atl_gated_bank.sv
dv/unit/gated_bank/tb_atl_gated_bank.sv

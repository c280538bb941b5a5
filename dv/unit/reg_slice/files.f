rtl/common/atl_clock_gate.sv
rtl/common/atl_reg_slice.sv

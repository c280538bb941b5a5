atl_clock_gate.sv
atl_gated_bank.sv
atl_gated_bank_formal.sv

atl_pkg.sv
atl_clock_gate.sv
atl_ort_state.sv
atl_formal_clock.sv
atl_gate_check.sv
atl_ort_gates.sv

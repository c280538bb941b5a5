atl_pkg.sv
atl_clock_gate.sv
atl_gated_bank.sv
atl_completer_slots.sv
atl_completer_lists.sv
atl_completer_drain.sv
atl_formal_clock.sv
atl_gate_check.sv
atl_completer_gates.sv

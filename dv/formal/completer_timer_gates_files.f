atl_pkg.sv
atl_clock_gate.sv
atl_gated_bank.sv
atl_fifo.sv
atl_completer_timer.sv
atl_formal_clock.sv
atl_gate_check.sv
atl_completer_timer_gates.sv

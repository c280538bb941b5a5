atl_pkg.sv
atl_alloc_if.sv
atl_tagstate_if.sv
atl_abort_if.sv
atl_walk_if.sv
atl_tick_if.sv
atl_clock_gate.sv
atl_ram_1r1w.sv
atl_gated_bank.sv
atl_rr_pick.sv
atl_timeout_timebase.sv
atl_timeout.sv
atl_formal_clock.sv
atl_gate_check.sv
atl_timeout_gates.sv

atl_pkg.sv
atl_strike_if.sv
atl_hcmd_if.sv
atl_hlookup_if.sv
atl_walk_if.sv
atl_drain_if.sv
atl_tick_if.sv
atl_log_if.sv
atl_pwr_if.sv
atl_clock_gate.sv
atl_rr_pick.sv
atl_health.sv
atl_formal_clock.sv
atl_gate_check.sv
atl_health_gates.sv

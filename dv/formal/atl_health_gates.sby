[options]
mode prove
multiclock on
timeout 300

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -f health_gates_files.f --top atl_health_gates
prep -top atl_health_gates

[files]
health_gates_files.f
../../rtl/pkg/atl_pkg.sv
../../rtl/if/atl_strike_if.sv
../../rtl/if/atl_hcmd_if.sv
../../rtl/if/atl_hlookup_if.sv
../../rtl/if/atl_walk_if.sv
../../rtl/if/atl_drain_if.sv
../../rtl/if/atl_tick_if.sv
../../rtl/if/atl_log_if.sv
../../rtl/if/atl_pwr_if.sv
../../rtl/common/atl_clock_gate.sv
../../rtl/common/atl_rr_pick.sv
../../rtl/health/atl_health.sv
atl_formal_clock.sv
atl_gate_check.sv
atl_health_gates.sv

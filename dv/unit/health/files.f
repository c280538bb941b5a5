rtl/pkg/atl_pkg.sv
rtl/if/atl_strike_if.sv
rtl/if/atl_hcmd_if.sv
rtl/if/atl_hlookup_if.sv
rtl/if/atl_walk_if.sv
rtl/if/atl_drain_if.sv
rtl/if/atl_tick_if.sv
rtl/if/atl_log_if.sv
rtl/if/atl_pwr_if.sv
rtl/common/atl_clock_gate.sv
rtl/common/atl_rr_pick.sv
rtl/health/atl_health.sv
rtl/checkers/atl_reset_seen.sv
rtl/checkers/atl_health_chk.sv
dv/unit/health/atl_health_tb.sv

rtl/pkg/atl_pkg.sv
rtl/if/atl_alloc_if.sv
rtl/if/atl_tagstate_if.sv
rtl/if/atl_abort_if.sv
rtl/if/atl_walk_if.sv
rtl/if/atl_tick_if.sv
rtl/common/atl_ram_1r1w.sv
rtl/common/atl_gated_bank.sv
rtl/common/atl_clock_gate.sv
rtl/timeout/atl_timeout_timebase.sv
rtl/common/atl_rr_pick.sv
rtl/timeout/atl_timeout.sv
rtl/checkers/atl_reset_seen.sv
rtl/checkers/atl_timeout_chk.sv
rtl/checkers/atl_gated_bank_chk.sv
dv/unit/timeout/atl_timeout_tb.sv

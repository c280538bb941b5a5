[options]
mode prove
multiclock on
timeout 300

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -f timeout_gates_files.f --top atl_timeout_gates
prep -top atl_timeout_gates

[files]
timeout_gates_files.f
../../rtl/pkg/atl_pkg.sv
../../rtl/if/atl_alloc_if.sv
../../rtl/if/atl_tagstate_if.sv
../../rtl/if/atl_abort_if.sv
../../rtl/if/atl_walk_if.sv
../../rtl/if/atl_tick_if.sv
../../rtl/common/atl_clock_gate.sv
../../rtl/common/atl_ram_1r1w.sv
../../rtl/common/atl_gated_bank.sv
../../rtl/common/atl_rr_pick.sv
../../rtl/timeout/atl_timeout_timebase.sv
../../rtl/timeout/atl_timeout.sv
atl_formal_clock.sv
atl_gate_check.sv
atl_timeout_gates.sv

[options]
mode prove
multiclock on
timeout 300

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -f completer_timer_gates_files.f --top atl_completer_timer_gates
prep -top atl_completer_timer_gates

[files]
completer_timer_gates_files.f
../../rtl/pkg/atl_pkg.sv
../../rtl/common/atl_clock_gate.sv
../../rtl/common/atl_gated_bank.sv
../../rtl/common/atl_fifo.sv
../../rtl/completer/atl_completer_timer.sv
atl_formal_clock.sv
atl_gate_check.sv
atl_completer_timer_gates.sv

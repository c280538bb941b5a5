[options]
mode prove
multiclock on
timeout 300

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -f ort_gates_files.f --top atl_ort_gates
prep -top atl_ort_gates

[files]
ort_gates_files.f
../../rtl/pkg/atl_pkg.sv
../../rtl/common/atl_clock_gate.sv
../../rtl/ort/atl_ort_state.sv
atl_formal_clock.sv
atl_gate_check.sv
atl_ort_gates.sv

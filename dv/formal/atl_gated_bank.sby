[tasks]
gates

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -f gated_bank_files.f --top atl_gated_bank_formal
prep -top atl_gated_bank_formal

[files]
gated_bank_files.f
../../rtl/common/atl_clock_gate.sv
../../rtl/common/atl_gated_bank.sv
atl_gated_bank_formal.sv

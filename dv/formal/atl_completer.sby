[tasks]
drain

[options]
drain: mode bmc
drain: depth 10

[engines]
drain: abc bmc3

[script]
drain: read_slang -D SYNTHESIS -f completer_files.f --top atl_completer_formal
prep -top atl_completer_formal
setundef -undriven -anyseq

[files]
completer_files.f
../../rtl/pkg/atl_pkg.sv
../../rtl/if/atl_axi_if.sv
../../rtl/if/atl_msg_if.sv
../../rtl/if/atl_pwr_if.sv
../../rtl/if/atl_tick_if.sv
atl_clock_gate_ungated.sv
../../rtl/common/atl_fifo.sv
../../rtl/common/atl_ram_1r1w.sv
../../rtl/common/atl_gated_bank.sv
../../rtl/common/atl_reg_slice.sv
../../rtl/completer/atl_completer_lists.sv
../../rtl/completer/atl_completer_slots.sv
atl_completer_timer_free.sv
../../rtl/completer/atl_completer_drain.sv
../../rtl/completer/atl_completer_tx.sv
../../rtl/completer/atl_completer.sv
atl_completer_formal.sv

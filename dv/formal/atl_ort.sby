[tasks]
safety
progress

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
safety: read_slang -D SYNTHESIS -f files.f --top atl_ort_formal
progress: read_slang -D SYNTHESIS -D ATL_FORMAL_PROGRESS -f files.f --top atl_ort_formal
prep -top atl_ort_formal

[files]
files.f
../../rtl/pkg/atl_pkg.sv
../../rtl/if/atl_alloc_if.sv
../../rtl/if/atl_tx_if.sv
../../rtl/if/atl_rsp_if.sv
../../rtl/if/atl_abort_if.sv
../../rtl/if/atl_ret_if.sv
../../rtl/if/atl_cpl_if.sv
../../rtl/if/atl_strike_if.sv
../../rtl/if/atl_log_if.sv
../../rtl/if/atl_tagstate_if.sv
atl_clock_gate_ungated.sv
../../rtl/common/atl_ram_1r1w.sv
../../rtl/common/atl_read_stage.sv
../../rtl/common/atl_fifo_ram.sv
../../rtl/ort/atl_ort_state.sv
../../rtl/ort/atl_ort_free.sv
../../rtl/ort/atl_ort_log.sv
../../rtl/ort/atl_ort.sv
atl_ort_formal.sv

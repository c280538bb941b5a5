atl_pkg.sv
atl_alloc_if.sv
atl_tx_if.sv
atl_rsp_if.sv
atl_abort_if.sv
atl_ret_if.sv
atl_cpl_if.sv
atl_strike_if.sv
atl_log_if.sv
atl_tagstate_if.sv
atl_clock_gate_ungated.sv
atl_ram_1r1w.sv
atl_read_stage.sv
atl_fifo_ram.sv
atl_ort_state.sv
atl_ort_free.sv
atl_ort_log.sv
atl_ort.sv
atl_ort_formal.sv

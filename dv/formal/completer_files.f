atl_pkg.sv
atl_axi_if.sv
atl_msg_if.sv
atl_pwr_if.sv
atl_tick_if.sv
atl_clock_gate_ungated.sv
atl_fifo.sv
atl_ram_1r1w.sv
atl_gated_bank.sv
atl_reg_slice.sv
atl_completer_lists.sv
atl_completer_slots.sv
atl_completer_timer_free.sv
atl_completer_drain.sv
atl_completer_tx.sv
atl_completer.sv
atl_completer_formal.sv

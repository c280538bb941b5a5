atl_pkg.sv
atl_rob_alloc_if.sv
atl_rob_data_if.sv
atl_cpl_if.sv
atl_ret_if.sv
atl_axi_if.sv
atl_pwr_if.sv
atl_clock_gate.sv
atl_ram_1r1w.sv
atl_gated_bank.sv
atl_fifo.sv
atl_read_stage.sv
atl_fifo_ram.sv
atl_reg_slice.sv
atl_rob_list.sv
atl_rob_rd.sv
atl_rob_wr.sv
atl_rob.sv
atl_formal_clock.sv
atl_gate_check.sv
atl_rob_gates.sv

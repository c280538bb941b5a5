rtl/pkg/atl_pkg.sv
rtl/if/atl_rob_alloc_if.sv
rtl/if/atl_rob_data_if.sv
rtl/if/atl_cpl_if.sv
rtl/if/atl_ret_if.sv
rtl/if/atl_axi_if.sv
rtl/if/atl_pwr_if.sv
rtl/common/atl_ram_1r1w.sv
rtl/common/atl_gated_bank.sv
rtl/common/atl_fifo.sv
rtl/common/atl_read_stage.sv
rtl/common/atl_fifo_ram.sv
rtl/common/atl_clock_gate.sv
rtl/common/atl_reg_slice.sv
rtl/rob/atl_rob_list.sv
rtl/rob/atl_rob_rd.sv
rtl/rob/atl_rob_wr.sv
rtl/rob/atl_rob.sv
rtl/checkers/atl_rob_chk.sv
rtl/checkers/atl_gated_bank_chk.sv
dv/unit/rob/atl_rob_tb.sv

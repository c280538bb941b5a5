[options]
mode prove
multiclock on
timeout 300

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -f rob_gates_files.f --top atl_rob_gates
prep -top atl_rob_gates
# Map the RAM models to flops, or the counterexample trace cannot be written
memory_map

[files]
rob_gates_files.f
../../rtl/pkg/atl_pkg.sv
../../rtl/if/atl_rob_alloc_if.sv
../../rtl/if/atl_rob_data_if.sv
../../rtl/if/atl_cpl_if.sv
../../rtl/if/atl_ret_if.sv
../../rtl/if/atl_axi_if.sv
../../rtl/if/atl_pwr_if.sv
../../rtl/common/atl_clock_gate.sv
../../rtl/common/atl_ram_1r1w.sv
../../rtl/common/atl_gated_bank.sv
../../rtl/common/atl_fifo.sv
../../rtl/common/atl_read_stage.sv
../../rtl/common/atl_fifo_ram.sv
../../rtl/common/atl_reg_slice.sv
../../rtl/rob/atl_rob_list.sv
../../rtl/rob/atl_rob_rd.sv
../../rtl/rob/atl_rob_wr.sv
../../rtl/rob/atl_rob.sv
atl_formal_clock.sv
atl_gate_check.sv
atl_rob_gates.sv

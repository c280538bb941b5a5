[tasks]
safety
progress
returns
reach

[options]
vcd_sim on
safety: mode bmc
safety: depth 11
progress: mode bmc
progress: depth 14
returns: mode bmc
returns: depth 17
reach: mode cover
reach: depth 17

[engines]
safety: abc bmc3
progress: abc bmc3
returns: abc bmc3
reach: smtbmc yices

[script]
safety: read_slang -D SYNTHESIS -f rob_files.f --top atl_rob_formal
progress: read_slang -D SYNTHESIS -D ATL_FORMAL_PROGRESS -f rob_files.f --top atl_rob_formal
returns: read_slang -D SYNTHESIS -D ATL_FORMAL_RETURNS -G LINK_TAGS=2 -f rob_files.f --top atl_rob_formal
reach: read_slang -D SYNTHESIS -D ATL_FORMAL_RETURNS -G LINK_TAGS=2 -f rob_files.f --top atl_rob_formal
prep -top atl_rob_formal
flatten
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
rob_files.f
../../rtl/pkg/atl_pkg.sv
../../rtl/if/atl_rob_alloc_if.sv
../../rtl/if/atl_rob_data_if.sv
../../rtl/if/atl_cpl_if.sv
../../rtl/if/atl_ret_if.sv
../../rtl/if/atl_axi_if.sv
../../rtl/if/atl_pwr_if.sv
atl_clock_gate_ungated.sv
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
atl_rob_formal.sv

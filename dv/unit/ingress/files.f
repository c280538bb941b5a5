rtl/pkg/atl_pkg.sv
rtl/if/atl_axi_if.sv
rtl/if/atl_tbl_if.sv
rtl/if/atl_hlookup_if.sv
rtl/if/atl_alloc_if.sv
rtl/if/atl_rob_alloc_if.sv
rtl/if/atl_cpl_if.sv
rtl/if/atl_pwr_if.sv
rtl/if/atl_drain_if.sv
rtl/if/atl_tx_if.sv
rtl/if/atl_msg_if.sv
rtl/common/atl_ram_1p.sv
rtl/common/atl_ram_1r1w.sv
rtl/common/atl_fifo.sv
rtl/common/atl_gated_bank.sv
rtl/common/atl_read_stage.sv
rtl/common/atl_fifo_ram.sv
rtl/ingress/atl_ingress_check.sv
rtl/ingress/atl_ingress_wbuf.sv
rtl/ingress/atl_ingress_pipe.sv
rtl/ingress/atl_ingress_tx.sv
rtl/ingress/atl_ingress.sv
rtl/checkers/atl_ingress_chk.sv
dv/unit/ingress/tb_ingress.sv

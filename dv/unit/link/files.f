rtl/pkg/atl_pkg.sv
rtl/if/atl_msg_if.sv
rtl/if/atl_pwr_if.sv
rtl/if/atl_tagstate_if.sv
rtl/common/atl_fifo.sv
rtl/common/atl_ram_1r1w.sv
rtl/common/atl_reset.sv
rtl/common/atl_read_stage.sv
rtl/link/atl_link_rxq.sv
rtl/link/atl_link_rx.sv
rtl/link/atl_link_tx.sv
rtl/link/atl_link_pwr.sv
rtl/link/atl_link.sv
rtl/checkers/atl_link_chk.sv
dv/unit/link/tb_atl_link.sv

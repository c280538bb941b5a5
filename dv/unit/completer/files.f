rtl/pkg/atl_pkg.sv
rtl/if/atl_axi_if.sv
rtl/if/atl_msg_if.sv
rtl/if/atl_pwr_if.sv
rtl/if/atl_tick_if.sv
rtl/common/atl_clock_gate.sv
rtl/common/atl_reset.sv
rtl/common/atl_fifo.sv
rtl/common/atl_ram_1r1w.sv
rtl/common/atl_gated_bank.sv
rtl/common/atl_reg_slice.sv
rtl/completer/atl_completer_lists.sv
rtl/completer/atl_completer_slots.sv
rtl/completer/atl_completer_timer.sv
rtl/completer/atl_completer_drain.sv
rtl/completer/atl_completer_tx.sv
rtl/completer/atl_completer.sv
rtl/checkers/atl_completer_chk.sv
rtl/checkers/atl_gated_bank_chk.sv
dv/unit/completer/tb_atl_completer.sv

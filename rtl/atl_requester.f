rtl/pkg/atl_pkg.sv
rtl/if/atl_abort_if.sv
rtl/if/atl_alloc_if.sv
rtl/if/atl_axi_if.sv
rtl/if/atl_cpl_if.sv
rtl/if/atl_drain_if.sv
rtl/if/atl_hcmd_if.sv
rtl/if/atl_hlookup_if.sv
rtl/if/atl_log_if.sv
rtl/if/atl_msg_if.sv
rtl/if/atl_pwr_if.sv
rtl/if/atl_ret_if.sv
rtl/if/atl_rob_alloc_if.sv
rtl/if/atl_rob_data_if.sv
rtl/if/atl_rsp_if.sv
rtl/if/atl_strike_if.sv
rtl/if/atl_tagstate_if.sv
rtl/if/atl_tbl_if.sv
rtl/if/atl_tick_if.sv
rtl/if/atl_tx_if.sv
rtl/if/atl_walk_if.sv
rtl/common/atl_clock_gate.sv
rtl/common/atl_reset.sv
rtl/common/atl_fifo.sv
rtl/common/atl_read_stage.sv
rtl/common/atl_fifo_ram.sv
rtl/common/atl_ram_1p.sv
rtl/common/atl_ram_1r1w.sv
rtl/common/atl_gated_bank.sv
rtl/common/atl_reg_slice.sv
rtl/ingress/atl_ingress.sv
rtl/ingress/atl_ingress_check.sv
rtl/ingress/atl_ingress_pipe.sv
rtl/ingress/atl_ingress_tx.sv
rtl/ingress/atl_ingress_wbuf.sv
rtl/ort/atl_ort.sv
rtl/ort/atl_ort_free.sv
rtl/ort/atl_ort_log.sv
rtl/ort/atl_ort_state.sv
rtl/rsp_match/atl_rsp_match.sv
rtl/rob/atl_rob.sv
rtl/rob/atl_rob_list.sv
rtl/rob/atl_rob_rd.sv
rtl/rob/atl_rob_wr.sv
rtl/common/atl_rr_pick.sv
rtl/timeout/atl_timeout.sv
rtl/timeout/atl_timeout_timebase.sv
rtl/health/atl_health.sv
rtl/link/atl_link.sv
rtl/link/atl_link_pwr.sv
rtl/link/atl_link_rx.sv
rtl/link/atl_link_rxq.sv
rtl/link/atl_link_tx.sv
rtl/regs/atl_regs.sv
rtl/top/atl_core.sv
rtl/top/atl_requester_top.sv

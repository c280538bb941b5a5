rtl/checkers/atl_credit_chk.sv
rtl/checkers/atl_gated_bank_chk.sv
rtl/checkers/atl_health_chk.sv
rtl/checkers/atl_ingress_chk.sv
rtl/checkers/atl_link_chk.sv
rtl/checkers/atl_ort_chk.sv
rtl/checkers/atl_ort_formal_chk.sv
rtl/checkers/atl_regs_chk.sv
rtl/checkers/atl_reset_seen.sv
rtl/checkers/atl_rob_chk.sv
rtl/checkers/atl_rsp_match_chk.sv
rtl/checkers/atl_timeout_chk.sv

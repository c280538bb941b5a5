# Unit testbench of atl_gated_bank, one build per configuration

GATED_BANK_CONFIGS := d8_g2_noreset d8_g2_reset d12_g4_noreset d12_g4_reset
GATED_BANK_d8_g2_noreset := WIDTH=16 DEPTH=8 GROUP_SIZE=2 RESET=0 RESET_VALUE=0
GATED_BANK_d8_g2_reset := WIDTH=16 DEPTH=8 GROUP_SIZE=2 RESET=1 RESET_VALUE=42435
GATED_BANK_d12_g4_noreset := WIDTH=12 DEPTH=12 GROUP_SIZE=4 RESET=0 RESET_VALUE=0
GATED_BANK_d12_g4_reset := WIDTH=12 DEPTH=12 GROUP_SIZE=4 RESET=1 RESET_VALUE=1447

.PHONY: test_unit_gated_bank $(addprefix test_unit_gated_bank_,$(GATED_BANK_CONFIGS))
test_unit_gated_bank:
	@$(MAKE) --no-print-directory -k $(addprefix test_unit_gated_bank_,$(GATED_BANK_CONFIGS))

# The test reads the parameters from ATL_UNIT_CONFIG
$(addprefix test_unit_gated_bank_,$(GATED_BANK_CONFIGS)): export ATL_UNIT_CONFIG = $(GATED_BANK_$*)
$(addprefix test_unit_gated_bank_,$(GATED_BANK_CONFIGS)): test_unit_gated_bank_%:
	$(call cocotb_run,unit_gated_bank_$*,tb_atl_gated_bank,dv/unit/gated_bank/files.f,test_atl_gated_bank,dv/unit/gated_bank,$(addprefix -G,$(GATED_BANK_$*)))

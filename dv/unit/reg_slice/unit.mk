# Unit testbench of atl_reg_slice: the four settings of SKID and GATE_VALID,
# and the settings of the reorder buffer's R output and the completer's R input

REG_SLICE_CONFIGS := skid_gated skid_ungated plain_gated plain_ungated rob_r_out completer_r_in
REG_SLICE_skid_gated := WIDTH=16 SKID=1 GATE_VALID=1
REG_SLICE_skid_ungated := WIDTH=16 SKID=1 GATE_VALID=0
REG_SLICE_plain_gated := WIDTH=16 SKID=0 GATE_VALID=1
REG_SLICE_plain_ungated := WIDTH=16 SKID=0 GATE_VALID=0
REG_SLICE_rob_r_out := WIDTH=16 SKID=0 GATE_VALID=1 GATE_READY=0 EAGER_LOAD=0 GATE_CLOCK=1
REG_SLICE_completer_r_in := WIDTH=16 SKID=1 GATE_VALID=0 GATE_READY=1 EAGER_LOAD=1 GATE_CLOCK=0

.PHONY: test_unit_reg_slice $(addprefix test_unit_reg_slice_,$(REG_SLICE_CONFIGS))
test_unit_reg_slice:
	@$(MAKE) --no-print-directory -k $(addprefix test_unit_reg_slice_,$(REG_SLICE_CONFIGS))

# The test reads the parameters from ATL_UNIT_CONFIG
$(addprefix test_unit_reg_slice_,$(REG_SLICE_CONFIGS)): export ATL_UNIT_CONFIG = $(REG_SLICE_$*)
$(addprefix test_unit_reg_slice_,$(REG_SLICE_CONFIGS)): test_unit_reg_slice_%:
	$(call cocotb_run,unit_reg_slice_$*,atl_reg_slice,dv/unit/reg_slice/files.f,test_atl_reg_slice,dv/unit/reg_slice,$(addprefix -G,$(REG_SLICE_$*)))

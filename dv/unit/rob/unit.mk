# Unit testbench of the reorder buffer

.PHONY: test_unit_rob
test_unit_rob:
	$(call cocotb_run,unit_rob,atl_rob_tb,dv/unit/rob/files.f,test_atl_rob,dv/unit/rob,)

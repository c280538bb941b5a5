# Unit testbench of atl_health

.PHONY: test_unit_health
test_unit_health:
	$(call cocotb_run,unit_health,atl_health_tb,dv/unit/health/files.f,test_atl_health,dv/unit/health,)

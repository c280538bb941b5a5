# Unit testbench of atl_timeout

.PHONY: test_unit_timeout
test_unit_timeout:
	$(call cocotb_run,unit_timeout,atl_timeout_tb,dv/unit/timeout/files.f,test_atl_timeout,dv/unit/timeout,)

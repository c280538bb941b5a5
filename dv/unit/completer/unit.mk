# Unit testbench of atl_completer

.PHONY: test_unit_completer
test_unit_completer:
	$(call cocotb_run,unit_completer,tb_atl_completer,dv/unit/completer/files.f,test_atl_completer,dv/unit/completer,)

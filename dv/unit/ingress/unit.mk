# Unit testbench of atl_ingress

.PHONY: test_unit_ingress
test_unit_ingress:
	$(call cocotb_run,unit_ingress,tb_ingress,dv/unit/ingress/files.f,test_ingress,dv/unit/ingress,)

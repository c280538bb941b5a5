# Unit testbench of atl_link, in the bridge and requester builds

.PHONY: test_unit_link test_unit_link_bridge test_unit_link_requester
test_unit_link:
	@$(MAKE) --no-print-directory -k test_unit_link_bridge test_unit_link_requester

test_unit_link_bridge:
	$(call cocotb_run,unit_link_bridge,tb_atl_link,dv/unit/link/files.f,test_atl_link,dv/unit/link,-GHAS_COMPLETER=1)

test_unit_link_requester:
	$(call cocotb_run,unit_link_requester,tb_atl_link,dv/unit/link/files.f,test_atl_link,dv/unit/link,-GHAS_COMPLETER=0)

# Top-level tests of register strobes and map read-back on both builds, and of the completer's late drops

.PHONY: test_reg_strobes test_reg_strobes_requester test_reg_strobes_bridge test_cpl_late

test_reg_strobes: test_reg_strobes_requester test_reg_strobes_bridge

test_reg_strobes_requester: COCOTB_ENV += ATL_TOP=$(TOP_requester)
test_reg_strobes_requester:
	$(call tb_run,tb_reg_strobes_requester,requester,test_reg_strobes)

test_reg_strobes_bridge:
	$(call tb_run,tb_reg_strobes_bridge,bridge,test_reg_strobes)

test_cpl_late:
	$(call tb_run,tb_cpl_late,bridge,test_cpl_late)

TB_TESTS += test_reg_strobes_requester test_reg_strobes_bridge test_cpl_late

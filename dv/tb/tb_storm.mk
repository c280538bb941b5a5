# Random storms of failures, drains, timeouts and late responses on both builds

.PHONY: test_storm test_storm_bridge

test_storm: COCOTB_ENV += ATL_TOP=$(TOP_requester)
test_storm:
	$(call tb_run,tb_storm,requester,test_storm)

test_storm_bridge:
	$(call tb_run,tb_storm_bridge,bridge,test_storm)

TB_TESTS += test_storm test_storm_bridge

# Top-level tests of the low-power handshake, resets and failures against returns of read slots and local tokens, on both builds

.PHONY: test_power_returns test_power_returns_bridge

test_power_returns: COCOTB_ENV += ATL_TOP=$(TOP_requester)
test_power_returns:
	$(call tb_run,tb_power_returns,requester,test_power_returns)

test_power_returns_bridge:
	$(call tb_run,tb_power_returns_bridge,bridge,test_power_returns)

TB_TESTS += test_power_returns test_power_returns_bridge

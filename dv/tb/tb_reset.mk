# Resets against the port rules, on both builds, and the bridge with local memory reset beside it

.PHONY: test_reset_ports test_reset_ports_requester test_reset_ports_bridge test_reset_local

test_reset_ports: test_reset_ports_requester test_reset_ports_bridge

test_reset_ports_requester: COCOTB_ENV += ATL_TOP=$(TOP_requester)
test_reset_ports_requester:
	$(call tb_run,tb_reset_ports_requester,requester,test_reset_ports)

test_reset_ports_bridge:
	$(call tb_run,tb_reset_ports_bridge,bridge,test_reset_ports)

test_reset_local:
	$(call tb_run,tb_reset_local,bridge,test_reset_local)

TB_TESTS += test_reset_ports_requester test_reset_ports_bridge test_reset_local

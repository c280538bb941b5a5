# Return order on clustered IDs with aborts and heavy R and B backpressure, on both builds

.PHONY: test_return_order test_return_order_bridge

test_return_order: COCOTB_ENV += ATL_TOP=$(TOP_requester)
test_return_order:
	$(call tb_run,tb_return_order,requester,test_return_order)

test_return_order_bridge:
	$(call tb_run,tb_return_order_bridge,bridge,test_return_order)

TB_TESTS += test_return_order test_return_order_bridge

# Top-level tests of the read-slot and local-token limits of allocation, on both builds

.PHONY: test_credits test_credits_bridge

test_credits: COCOTB_ENV += ATL_TOP=$(TOP_requester)
test_credits:
	$(call tb_run,tb_credits,requester,test_credits)

test_credits_bridge:
	$(call tb_run,tb_credits_bridge,bridge,test_credits)

TB_TESTS += test_credits test_credits_bridge

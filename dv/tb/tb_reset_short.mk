# Short resets at many alignments under busy traffic, on both builds

.PHONY: test_reset_short test_reset_short_bridge

test_reset_short: COCOTB_ENV += ATL_TOP=$(TOP_requester)
test_reset_short:
	$(call tb_run,tb_reset_short,requester,test_reset_short)

test_reset_short_bridge:
	$(call tb_run,tb_reset_short_bridge,bridge,test_reset_short)

TB_TESTS += test_reset_short test_reset_short_bridge

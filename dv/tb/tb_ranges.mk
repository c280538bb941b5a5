# Top-level tests at the ends of the tag, token and header field ranges

.PHONY: test_ranges test_ranges_bridge

test_ranges:
	$(call tb_run,tb_ranges,requester,test_ranges)

test_ranges_bridge:
	$(call tb_run,tb_ranges_bridge,bridge,test_ranges_bridge)

TB_TESTS += test_ranges test_ranges_bridge

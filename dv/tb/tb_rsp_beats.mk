# Top-level tests of link messages whose beats do not fit their header

.PHONY: test_rsp_beats test_rsp_beats_bridge

test_rsp_beats: COCOTB_ENV += ATL_TOP=$(TOP_requester)
test_rsp_beats:
	$(call tb_run,tb_rsp_beats,requester,test_rsp_beats)

test_rsp_beats_bridge:
	$(call tb_run,tb_rsp_beats_bridge,bridge,test_rsp_beats)

TB_TESTS += test_rsp_beats test_rsp_beats_bridge

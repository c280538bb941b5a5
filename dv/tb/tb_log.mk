# Top-level tests of the error log and of dropped drain answers

.PHONY: test_log

test_log:
	$(call tb_run,tb_log,requester,test_log)

TB_TESTS += test_log

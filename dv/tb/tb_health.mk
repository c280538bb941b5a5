# Top-level tests of timeouts, quarantine, destination health and drains

.PHONY: test_timeout test_health test_review timeout_window fail_target

test_timeout:
	$(call tb_run,tb_timeout,requester,test_timeout)

test_health:
	$(call tb_run,tb_health,requester,test_health)

test_review:
	$(call tb_run,tb_review,requester,test_review)

# Measured targets
timeout_window: COCOTB_ENV += COCOTB_TEST_FILTER=test_timeout_window
timeout_window:
	$(call tb_run,tb_timeout_window,requester,test_targets)

fail_target: COCOTB_ENV += COCOTB_TEST_FILTER=test_fail_target
fail_target:
	$(call tb_run,tb_fail_target,requester,test_targets)

TB_TESTS += test_timeout test_health test_review timeout_window fail_target

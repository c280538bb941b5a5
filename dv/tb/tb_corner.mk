# Top-level tests of a due request meeting a failure, and of a drain that wakes the link

.PHONY: test_due_fail test_drain_power

test_due_fail:
	$(call tb_run,tb_due_fail,requester,test_due_fail)

test_drain_power:
	$(call tb_run,tb_drain_power,requester,test_drain_power)

TB_TESTS += test_due_fail test_drain_power

# Destination failure, drain start and re-admission swept cycle by cycle

.PHONY: test_fail_sweep test_fail_sweep_bridge

test_fail_sweep:
	$(call tb_run,tb_fail_sweep,requester,test_fail_sweep)

test_fail_sweep_bridge:
	$(call tb_run,tb_fail_sweep_bridge,bridge,test_fail_sweep)

TB_TESTS += test_fail_sweep test_fail_sweep_bridge

# Top-level tests of timeouts, quarantine, destination health and drains

TB_DIR ?= dv/tb
TB_SEED ?= 1
TB_PYTHON ?= python3
TB_HEALTH_BUILD ?= build/tb_health
TB_HEALTH_RUN = $(TB_PYTHON) $(TB_DIR)/run_top.py --build $(TB_HEALTH_BUILD) --seed $(TB_SEED)

.PHONY: test_timeout test_health test_review timeout_window fail_target

test_timeout:
	$(TB_HEALTH_RUN) --module test_timeout

test_health:
	$(TB_HEALTH_RUN) --module test_health

test_review:
	$(TB_HEALTH_RUN) --module test_review

timeout_window:
	$(TB_HEALTH_RUN) --module test_targets --testcase test_timeout_window

fail_target:
	$(TB_HEALTH_RUN) --module test_targets --testcase test_fail_target

TB_TESTS += test_timeout test_health test_review timeout_window fail_target

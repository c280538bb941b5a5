# Line, branch and cover-point coverage of both builds

# The throughput and timeout-window targets repeat the traffic of the
# functional tests for tens of thousands of cycles and would be the longest
# runs, and the idle target has a toggle build of its own, so all are left out.
COVERAGE_BUILD ?= $(BUILD)/coverage
COVERAGE_DATA = $(COVERAGE_BUILD)/data
COVERAGE_TESTS ?= $(filter-out test_model idle_target perf perf_bridge timeout_window,$(TESTS))
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_MINIMUM ?= 90
COVERAGE_SCRIPT := $(PYTHON) $(ROOT)/dv/coverage/merge_coverage.py
COVERAGE_MAKE = $(MAKE) --no-print-directory SIM=verilator ATL_COVERAGE=1 BUILD=$(COVERAGE_BUILD)/tests \
  BUILD_DIR=$(COVERAGE_BUILD)/tests MODEL_JOBS=

# The unit benches run while the two top-level models compile, and the
# top-level tests follow. Starting a top-level test before its model exists
# would leave its job slot idle on the build lock.
COVERAGE_UNIT_RUNS = $(addprefix coverage_run_,$(filter $(UNIT_TESTS),$(COVERAGE_TESTS)))
COVERAGE_TOP_RUNS = $(addprefix coverage_run_,$(filter-out $(UNIT_TESTS),$(filter $(COVERAGE_TESTS),$(TEST_ORDER))))

.PHONY: coverage coverage_models coverage_runs
coverage:
	@rm -rf $(COVERAGE_DATA); mkdir -p $(COVERAGE_DATA)
	@$(MAKE) --no-print-directory $(call job_pool,$(COVERAGE_JOBS)) -k coverage_models || true
	@$(MAKE) --no-print-directory $(call job_pool,$(COVERAGE_JOBS)) -k coverage_runs || true
	@$(COVERAGE_SCRIPT) report --data $(COVERAGE_DATA) --minimum $(COVERAGE_MINIMUM) \
	  $(COVERAGE_TESTS) | tee $(COVERAGE_BUILD)/report.txt; exit $${PIPESTATUS[0]}

coverage_models: $(if $(COVERAGE_TOP_RUNS),$(addprefix coverage_model_,$(BUILDS))) $(COVERAGE_UNIT_RUNS)

coverage_runs: $(COVERAGE_TOP_RUNS)

# A model that fails to build is left to its tests, which then fail
.PHONY: $(addprefix coverage_model_,$(BUILDS))
$(addprefix coverage_model_,$(BUILDS)): coverage_model_%:
	@start=$$(date +%s); \
	$(COVERAGE_MAKE) tb_model_$* > $(COVERAGE_DATA)/model_$*.log 2>&1; \
	echo "== model $* rc $$? $$(( $$(date +%s) - start )) s"

# Each run writes its own data file under its target's folder
coverage_run_%:
	@mkdir -p $(COVERAGE_DATA)/$*; start=$$(date +%s); \
	SIM_CMD_PREFIX="$(COVERAGE_SCRIPT) run $(COVERAGE_DATA)/$*" $(COVERAGE_MAKE) $* \
	  > $(COVERAGE_DATA)/$*.log 2>&1 || touch $(COVERAGE_DATA)/$*.failed; \
	echo "== $* $$(test -e $(COVERAGE_DATA)/$*.failed && echo failed || echo passed)" \
	  "$$(( $$(date +%s) - start )) s"

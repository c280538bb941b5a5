# Line, branch and cover-point coverage of the RTL over the unit and top-level tests

COVERAGE_BUILD ?= $(BUILD)/coverage
COVERAGE_DATA = $(COVERAGE_BUILD)/data
COVERAGE_TESTS ?= $(filter-out test_model,$(TESTS))
COVERAGE_MINIMUM ?= 90
COVERAGE_SCRIPT := $(PYTHON) $(ROOT)/dv/coverage/merge_coverage.py

# Every test target is run on Verilator with ATL_COVERAGE set, in a build
# folder of its own so that the plain test builds are left alone. The runner
# scripts start each simulation through SIM_CMD_PREFIX, which gives every run
# its own data file; the Makefile's own tests leave coverage.dat in their build
# folder, and both are gathered into one folder per target.
.PHONY: coverage
coverage:
	@rm -rf $(COVERAGE_BUILD); mkdir -p $(COVERAGE_DATA)
	@for target in $(COVERAGE_TESTS); do \
	  echo "== $$target (coverage)"; \
	  touch $(COVERAGE_DATA)/$$target.start; sleep 1; \
	  SIM_CMD_PREFIX="$(COVERAGE_SCRIPT) run $(COVERAGE_DATA)/$$target" \
	  $(MAKE) --no-print-directory SIM=verilator ATL_COVERAGE=1 BUILD=$(COVERAGE_BUILD)/tests \
	    BUILD_DIR=$(COVERAGE_BUILD)/tests TB_BUILD=$(COVERAGE_BUILD)/tests/tb \
	    TB3_BUILD=$(COVERAGE_BUILD)/tests/tb3 $$target \
	    || touch $(COVERAGE_DATA)/$$target.failed; \
	  $(COVERAGE_SCRIPT) collect $(COVERAGE_DATA)/$$target.start $(COVERAGE_DATA)/$$target \
	    $(COVERAGE_BUILD)/tests; \
	done
	@$(COVERAGE_SCRIPT) report --data $(COVERAGE_DATA) --minimum $(COVERAGE_MINIMUM) \
	  $(COVERAGE_TESTS) | tee $(COVERAGE_BUILD)/report.txt; exit $${PIPESTATUS[0]}

# Lines and branches that no test reached, for writing tests and exclusions
.PHONY: coverage_missed
coverage_missed:
	@$(COVERAGE_SCRIPT) missed $(wildcard $(COVERAGE_DATA)/*/*.dat)

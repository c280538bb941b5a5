# Commands of the team's synthesis, layout, simulation and equivalence tools

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

DEFAULT_SIM ?= poppy

# $(call synth_lint,TOP,FILELIST,CLOCK_GATE)
define synth_lint
	$(GATESYN) lint --top $(1) --rules chip --no-latches --blackbox $(3) -f $(2)
endef

# cocotb on Poppy through its VPI; it exits 0 after a failed test, so the
# results file is always checked
define cocotb_poppy
	@rm -f $(call cocotb_results,$(1)); mkdir -p $(BUILD)/poppy/$(1) $(dir $(call cocotb_results,$(1)))
	$(COCOTB_ENV) COCOTB_TOPLEVEL=$(2) COCOTB_TEST_MODULES=$(4) \
	  COCOTB_RESULTS_FILE=$(call cocotb_results,$(1)) PYTHONPATH=$(call cocotb_pythonpath,$(5)) \
	  $(POPPY) sim --top $(2) --timescale 1ns/1ps --seed $(SEED) \
	  --cache $(BUILD)/poppy/$(1) -vpi $(shell cocotb-config --lib-name-path vpi icarus) -f $(3) $(6)
	$(PYTHON) dv/test_summary.py --check $(call cocotb_results,$(1))
endef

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

# Full-size synthesis at the slow corner
include $(ROOT)/syn/asap7.mk

# $(call synth,TOP,FILELIST,OUTDIR); the summary notes of the run are kept in
# OUTDIR/summary.txt beside the reports
define synth
	@test -d "$(ASAP7_LIB_DIR)" || { echo "no ASAP7 platform at '$(ASAP7_DIR)': set FLOW_HOME"; exit 1; }
	@mkdir -p $(3); rm -f $(3)/run.json
	$(GATESYN) --run-record $(3)/run.json $(ROOT)/tools/synth.tcl $(1) $(2) $(ROOT)/syn/atl.sdc $(3) $(JOBS) \
	  $(ASAP7_SS_LIBS) -- $(ATL_MACRO_LIBS) > $(3)/synth.log 2>&1 || { tail -20 $(3)/synth.log; exit 1; }
	@grep -h 'FLOW-040\|FLOW-042\|FLOW-046' $(3)/synth.log | tee $(3)/summary.txt
	@cat $(3)/results.rpt $(3)/worst_ends.rpt >> $(3)/summary.txt
	@cat $(3)/results.rpt
endef

# Options that start MODULE from random values for the random-start runs
random_init_poppy = --two-state=random:$(SEED) --two-state-module $(1)

# Layout of the synthesized netlists
include $(ROOT)/tools/pnr.mk
include $(ROOT)/tools/netlist.mk

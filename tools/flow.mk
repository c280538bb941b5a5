# Commands of the team's synthesis, layout, simulation and equivalence tools

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

DEFAULT_SIM ?= poppy

# $(call synth_lint,TOP,FILELIST,CLOCK_GATE,LOGDIR)
#
# The first run refuses latches outside the clock-gate wrapper, loops, and
# undriven or multiply driven nets, with the wrapper as a black box. There its
# enable looks like a clock, so every register that feeds an enable is
# reported as clocking the gated bank (SV-258), and the race search behind
# those reports runs out of work (SV-291). The second run reads the wrapper's
# latch model and must show neither, which is what waives them in the first.
# Any other warning fails, a read that can pass the end of an array (SV-276)
# included.
LINT_GATE_WAIVED := SV-258 SV-291

define synth_lint
	@mkdir -p $(4)
	$(GATESYN) lint --top $(1) --rules chip --no-latches --blackbox $(3) -f $(2) > $(4)/lint_gate_box.log 2>&1 \
	  || { cat $(4)/lint_gate_box.log; exit 1; }
	$(GATESYN) lint --top $(1) --rules chip -f $(2) > $(4)/lint_gate_model.log 2>&1 \
	  || { cat $(4)/lint_gate_model.log; exit 1; }
	@bad=$$( { grep '^Warning:' $(4)/lint_gate_box.log | grep -v -F $(foreach code,$(LINT_GATE_WAIVED),-e '[$(code)]'); \
	  grep '^Warning:' $(4)/lint_gate_model.log; } ); \
	  gate=$$(awk '/^Warning: \[SV-(258|291)\]/ {n++} /^Note: \[SV-258\] [0-9]+ more/ {n += $$3} END {print n + 0}' \
	    $(4)/lint_gate_box.log); \
	  if [ -n "$$bad" ]; then echo "$$bad"; echo "synthesis lint: warnings that no waiver covers"; exit 1; fi; \
	  echo "synthesis lint of $(1): no latch, loop, undriven or multiply driven net;" \
	    "$$gate warnings of the black-boxed $(3) waived, none with its model"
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

# $(call synth_run,TOP,FILELIST,OUTDIR,UNITS,SDC,PARAMETERS,ENVIRONMENT) keeps
# the modules named in UNITS and gives the top the parameters NAME=VALUE; the
# summary notes of the run are kept in OUTDIR/summary.txt beside the reports
define synth_run
	@test -d "$(ASAP7_LIB_DIR)" || { echo "no ASAP7 platform at '$(ASAP7_DIR)': set FLOW_HOME"; exit 1; }
	@mkdir -p $(3); rm -f $(3)/run.json
	$(7) $(GATESYN) --run-record $(3)/run.json $(ROOT)/tools/synth.tcl $(1) $(2) $(5) $(3) $(JOBS) \
	  '$(subst $(space),$(comma),$(strip $(4)))' '$(subst $(space),$(comma),$(strip $(6)))' \
	  $(ASAP7_SS_LIBS) -- $(ATL_MACRO_LIBS) > $(3)/synth.log 2>&1 || { tail -20 $(3)/synth.log; exit 1; }
	@grep -h 'FLOW-040\|FLOW-042\|FLOW-046' $(3)/synth.log | tee $(3)/summary.txt
	@cat $(3)/results.rpt $(3)/worst_ends.rpt >> $(3)/summary.txt
	@cat $(3)/results.rpt
endef

# $(call synth,TOP,FILELIST,OUTDIR,UNITS) is a whole build at full size, which
# must have no path from an input port to an output port
define synth
	$(call synth_run,$(1),$(2),$(3),$(4),$(ROOT)/syn/atl.sdc,)
	@grep -qx 'no path is found' $(3)/io_paths.rpt || \
	  { echo "paths from input ports to output ports in $(1):"; cat $(3)/io_paths.rpt; exit 1; }
	@echo "no path from an input port to an output port in $(1)"
endef

# $(call synth_unit,UNIT,FILELIST,OUTDIR,PARAMETERS,SDC) is one unit alone as the
# top, at the parameters given. The SDC takes the unit from DESIGN_NAME, as
# in the layout.
define synth_unit
	$(call synth_run,$(1),$(2),$(3),,$(5),$(4),DESIGN_NAME=$(1))
endef

# $(call netlist_json,TOP,NETLIST,JSON) writes the modules, cells and nets of a
# netlist for the scripts in syn/
netlist_json = $(GATESYN) json $(addprefix --lib ,$(ASAP7_SS_LIBS)) $(addprefix --macro-lib ,$(ATL_MACRO_LIBS)) \
  --top $(1) --threads $(JOBS) -o $(3) $(2) > $(3).log 2>&1 || { tail -20 $(3).log; exit 1; }

# $(call unit_timing,UNITS,UNITDIR,OUTDIR,SDC) times each unit netlist of UNITDIR
# alone under the port budgets of SDC, several at once
define unit_timing
	@mkdir -p $(3)
	@printf '%s\n' $(1) | xargs -P $(JOBS) -I UNIT sh -c '$(GATESYN) $(ROOT)/tools/unit_timing.tcl UNIT \
	  $(2)/UNIT.v $(4) $(3) $(ASAP7_SS_LIBS) $(ATL_MACRO_LIBS) > $(3)/UNIT.log 2>&1 || \
	  { echo "timing of UNIT failed"; tail -5 $(3)/UNIT.log; exit 255; }'
endef

# Options that start MODULE from random values for the random-start runs
random_init_poppy = --two-state=random:$(SEED) --two-state-module $(1)

# Layout of the synthesized netlists
include $(ROOT)/tools/pnr.mk
include $(ROOT)/tools/netlist.mk

# Ashtabula-TL: lint, tests, synthesis lint and protocol models

SHELL := /bin/bash
.DEFAULT_GOAL := all

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(ROOT)/build
RESULTS := $(BUILD)/results
PYTHON ?= python3
JOBS ?= $(shell nproc)
SEED ?= 1

# Shipped builds
BUILDS := requester bridge
TOP_requester := atl_requester_top
TOP_bridge := atl_bridge_top
FLIST_requester := rtl/atl_requester.f
FLIST_bridge := rtl/atl_bridge.f
CHECKERS_requester := -f rtl/atl_checkers.f
CHECKERS_bridge := -f rtl/atl_checkers.f -f rtl/atl_checkers_bridge.f
LINT_WAIVERS := rtl/lint.vlt

# Units kept as modules in the synthesized netlist, each laid out and proved
# alone; the top module holds the reset register and nothing else
UNITS_requester := atl_ingress atl_ort atl_timeout atl_health atl_rsp_match atl_rob atl_link atl_regs
UNITS_bridge := $(UNITS_requester) atl_completer

# Simulator, synthesis and layout commands
include $(ROOT)/tools/flow.mk

# SIM selects the simulator of the cocotb tests: verilator, or the one that
# tools/flow.mk names. Coverage always runs on Verilator.
SIM ?= $(DEFAULT_SIM)

.PHONY: all lint test elab model formal clean
all: lint test elab

# Lint
.PHONY: $(addprefix lint_,$(BUILDS))
lint: $(addprefix lint_,$(BUILDS))

$(addprefix lint_,$(BUILDS)): lint_%:
	verilator --lint-only -Wall --assert --top-module $(TOP_$*) $(LINT_WAIVERS) -f $(FLIST_$*) $(CHECKERS_$*)
	slang --quiet --top $(TOP_$*) -f $(FLIST_$*) $(CHECKERS_$*)

# Synthesis lint: no latch outside the clock gate, no loop, no undriven or
# multiply driven net
.PHONY: $(addprefix elab_,$(BUILDS))
elab: $(addprefix elab_,$(BUILDS))

$(addprefix elab_,$(BUILDS)): elab_%:
	$(call synth_lint,$(TOP_$*),$(FLIST_$*),atl_clock_gate,$(BUILD)/elab/$*)

# Full-size synthesis and timing of each build
.PHONY: synth $(addprefix synth_,$(BUILDS))
synth: $(addprefix synth_,$(BUILDS))
	@echo "units of the two builds, netlist against netlist:"
	@for unit in $(UNITS_bridge); do \
	  requester=$(BUILD)/synth/requester/units/$$unit.v; bridge=$(BUILD)/synth/bridge/units/$$unit.v; \
	  [ -f $$requester ] || continue; \
	  if cmp -s <(sed 1d $$requester) <(sed 1d $$bridge); then echo "$$unit identical"; else echo "$$unit differs"; fi; \
	done

# Each unit module is also written alone to units/<unit>.v, and the check fails
# on logic outside the top and the units. The cells of each unit are counted
# where it is timed alone.
$(addprefix synth_,$(BUILDS)): synth_%:
	$(call synth,$(TOP_$*),$(FLIST_$*),$(BUILD)/synth/$*,$(UNITS_$*))
	@$(call netlist_json,$(TOP_$*),$(BUILD)/synth/$*/$(TOP_$*).v,$(BUILD)/synth/$*/$(TOP_$*).json)
	$(PYTHON) syn/netlist_units.py $(BUILD)/synth/$*/$(TOP_$*).v $(BUILD)/synth/$*/$(TOP_$*).json --top $(TOP_$*) \
	  --units $(subst $(space),$(comma),$(UNITS_$*)) --out $(BUILD)/synth/$* --block-ports syn/unit_budgets.sdc
	$(call unit_timing,$(UNITS_$*),$(BUILD)/synth/$*/units,$(BUILD)/synth/$*/timing,$(ROOT)/syn/unit_budgets.sdc)
	@set -o pipefail; awk 'BEGIN {printf "%-15s %9s %9s %6s %5s %10s\n", "unit", "cells", "registers", "macros", "gates", "area um2"} \
	  FILENAME ~ /counts$$/ {printf "%-15s %9d %9d %6d %5d %10.1f\n", $$1, $$2, $$3, $$4, $$5, $$6; macros += $$4; gates += $$5; next} \
	  $$1 == "cells" {cells = $$2} $$1 == "registers" {registers = $$2} $$1 == "area" {area = $$2} \
	  END {printf "%-15s %9d %9d %6d %5d %10.1f\n", "whole build", cells, registers, macros, gates, area}' \
	  $(foreach unit,$(UNITS_$*),$(BUILD)/synth/$*/timing/$(unit).counts) $(BUILD)/synth/$*/results.rpt \
	  | tee $(BUILD)/synth/$*/units.txt
	$(PYTHON) syn/unit_budgets.py $(BUILD)/synth/$*/unit_nets.tsv $(BUILD)/synth/$*/timing \
	  --tsv $(BUILD)/synth/$*/crossings.tsv > $(BUILD)/synth/$*/crossings.txt
	@echo "units timed alone under the budgets of syn/unit_budgets.sdc (worst and total slack, ps):"
	@for unit in $(UNITS_$*); do \
	  echo "$$unit $$(awk '/^wns/ {w = $$2} /^tns/ {t = $$2} END {print w, t}' $(BUILD)/synth/$*/timing/$$unit.budget.rpt)"; \
	done | tee $(BUILD)/synth/$*/budgets.txt
	@mkdir -p $(BUILD)/synth/$*/reference; $(foreach unit,$(UNITS_$*),$(call unit_reference,$(unit),$(FLIST_$*),$(BUILD)/synth/$*/reference,$(PARAMS_$*_$(unit))))
	@$(call unit_reference,$(TOP_$*),$(FLIST_$*),$(BUILD)/synth/$*/reference,,$(UNITS_$*))

# Layout unit by unit, outside CI
#
# Each unit of a build is laid out alone from its own netlist of the
# hierarchical synthesis, with one config and one set of constraints in
# syn/pnr. A unit whose netlist is the same in both builds (PNR_SHARED_UNITS)
# is laid out once, with the requester build, and the bridge target checks
# that the two netlists are the same before it takes that layout. make pnr
# runs PNR_JOBS layouts side by side and prints the figures of every unit.
UNITS := atl_ingress atl_ort atl_timeout atl_health atl_rsp_match atl_rob atl_link atl_regs
UNITS_requester := $(UNITS)
UNITS_bridge := $(UNITS) atl_completer
PNR_SHARED_UNITS ?=
PNR_JOBS ?= 3

UNIT_NETLIST_DIR_requester ?= $(BUILD)/synth/requester/units
UNIT_NETLIST_DIR_bridge ?= $(BUILD)/synth/bridge/units
unit_netlist = $(UNIT_NETLIST_DIR_$(1))/$(2).v
PNR_DIR = $(BUILD)/pnr/$(1)/$(2)

# Largest first, so that the small units fill the slots at the end
PNR_ORDER := atl_rob atl_completer atl_health atl_timeout atl_ort atl_ingress atl_link atl_regs atl_rsp_match
PNR_LAYOUTS := $(foreach unit,$(PNR_ORDER),$(foreach build,$(BUILDS),$(if $(filter $(unit),$(UNITS_$(build))),layout_$(build)_$(unit))))
PNR_OWN_LAYOUTS := $(filter-out $(addprefix layout_bridge_,$(PNR_SHARED_UNITS)),$(PNR_LAYOUTS))
PNR_TABLE_ROWS := $(foreach build,$(BUILDS),$(foreach unit,$(UNITS_$(build)),$(build):$(unit):$(call PNR_DIR,$(build),$(unit))))

.PHONY: pnr pnr_table $(PNR_LAYOUTS) $(addprefix layout_,$(BUILDS))
pnr: synth
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(PNR_LAYOUTS) || true
	@$(MAKE) --no-print-directory pnr_table

# Nets between the units of each build, from synthesis, for the check that
# the two sides of every crossing add up to the period
UNIT_NETS_requester ?= $(BUILD)/synth/requester/unit_nets.tsv
UNIT_NETS_bridge ?= $(BUILD)/synth/bridge/unit_nets.tsv

pnr_table:
	$(PYTHON) syn/pnr/pnr_report.py table $(PNR_TABLE_ROWS) $(foreach build,$(BUILDS),--nets $(build)=$(UNIT_NETS_$(build)))

# Every unit of one build from the netlists that synthesis left
$(addprefix layout_,$(BUILDS)): layout_%:
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(filter layout_$*_%,$(PNR_LAYOUTS)) || true
	$(PYTHON) syn/pnr/pnr_report.py table $(filter $*:%,$(PNR_TABLE_ROWS)) --nets $*=$(UNIT_NETS_$*)

$(filter layout_requester_%,$(PNR_OWN_LAYOUTS)): layout_requester_%:
	$(call pnr_unit,requester,$*,$(call unit_netlist,requester,$*),$(call PNR_DIR,requester,$*))

$(filter layout_bridge_%,$(PNR_OWN_LAYOUTS)): layout_bridge_%:
	$(call pnr_unit,bridge,$*,$(call unit_netlist,bridge,$*),$(call PNR_DIR,bridge,$*))

$(addprefix layout_bridge_,$(PNR_SHARED_UNITS)): layout_bridge_%: layout_requester_%
	cmp $(call unit_netlist,requester,$*) $(call unit_netlist,bridge,$*)
	rm -rf $(call PNR_DIR,bridge,$*); mkdir -p $(call PNR_DIR,bridge,$*)
	cp $(call PNR_DIR,requester,$*)/$*.v $(call PNR_DIR,requester,$*)/summary.txt $(call PNR_DIR,bridge,$*)/
	echo "$(call PNR_DIR,requester,$*)" > $(call PNR_DIR,bridge,$*)/shared_with

# One unit at reduced size
#
# A unit that cannot be laid out at full size is synthesized alone, as the
# top, with its own parameters overridden by REDUCED_PARAMS_<unit> on top of
# those that the build gives it. Its ports take the budgets of the layout
# constraints. The reference for the equivalence check is written with the
# same parameters, and the layout and the check take the netlist from there
# (REDUCED_NETLIST names another, such as the routed one).
REDUCED_PARAMS_atl_rob ?= NUM_TAGS=128 NUM_SLOTS=128
REDUCED_PARAMS_atl_ingress ?= WBUF_BEATS=16
REDUCED_DIR = $(BUILD)/synth/$(1)/reduced/$(2)
reduced_params = $(strip $(PARAMS_$(1)_$(2)) $(REDUCED_PARAMS_$(2)))
reduced_netlist = $(or $(REDUCED_NETLIST),$(call REDUCED_DIR,$(1),$(2))/$(2).v)

define reduced_rules
.PHONY: synth_reduced_$(1)_$(2) layout_reduced_$(1)_$(2) equiv_reduced_$(1)_$(2)
synth_reduced_$(1)_$(2):
	@test -n "$$(REDUCED_PARAMS_$(2))" || { echo "no reduced size of $(2): set REDUCED_PARAMS_$(2)"; exit 1; }
	@rm -rf $$(call REDUCED_DIR,$(1),$(2)); echo "$(2) of the $(1) build at $$(call reduced_params,$(1),$(2))"
	$$(call synth_unit,$(2),$$(FLIST_$(1)),$$(call REDUCED_DIR,$(1),$(2)),$$(call reduced_params,$(1),$(2)),$$(ROOT)/syn/pnr/atl_layout.sdc)
	$$(call unit_timing,$(2),$$(call REDUCED_DIR,$(1),$(2)),$$(call REDUCED_DIR,$(1),$(2))/timing,$$(ROOT)/syn/unit_budgets.sdc)
	@awk '{printf "%s: %d cells, %d registers, %d macros, %d clock gates, %.1f um2\n", $$$$1, $$$$2, $$$$3, $$$$4, $$$$5, $$$$6}' \
	  $$(call REDUCED_DIR,$(1),$(2))/timing/$(2).counts | tee $$(call REDUCED_DIR,$(1),$(2))/units.txt
	@mkdir -p $$(call REDUCED_DIR,$(1),$(2))/reference; \
	  $$(call unit_reference,$(2),$$(FLIST_$(1)),$$(call REDUCED_DIR,$(1),$(2))/reference,$$(call reduced_params,$(1),$(2)))

layout_reduced_$(1)_$(2):
	$$(call pnr_unit,$(1),$(2),$$(call reduced_netlist,$(1),$(2)),$$(BUILD)/pnr/$(1)/$(2)_reduced)

equiv_reduced_$(1)_$(2):
	$$(call unit_equivalence,$(2),$$(call reduced_netlist,$(1),$(2)),$$(call REDUCED_DIR,$(1),$(2))/reference,$$(BUILD)/equiv/$(1)/$(2)_reduced)
endef
$(foreach build,$(BUILDS),$(foreach unit,$(UNITS_$(build)),$(eval $(call reduced_rules,$(build),$(unit)))))

# Routed netlist of each build: the routed units stitched under the top of
# the hierarchical netlist of synthesis, in place of the synthesized units,
# then the netlist tests on it. Every unit must have been laid out.
.PHONY: $(addprefix gls_routed_,$(BUILDS))
HIER_NETLIST_requester ?= $(BUILD)/synth/requester/$(TOP_requester).v
HIER_NETLIST_bridge ?= $(BUILD)/synth/bridge/$(TOP_bridge).v
ROUTED_NETLIST = $(BUILD)/pnr/$(1)/$(TOP_$(1))_routed.v

$(addprefix gls_routed_,$(BUILDS)): gls_routed_%:
	$(PYTHON) syn/pnr/stitch_units.py --top $(TOP_$*) --netlist $(HIER_NETLIST_$*) \
	  --output $(call ROUTED_NETLIST,$*) $(foreach unit,$(UNITS_$*),$(call PNR_DIR,$*,$(unit))/$(unit).v)
	$(call netlist_sim,gls_routed_$*,$(TOP_$*),$(call ROUTED_NETLIST,$*))

# Netlist sign-off of each build: equivalence with the RTL, unit by unit, then
# the netlist simulated from X through reset and traffic. NETLIST_<build> is
# the whole netlist of make synth unless set to another, such as a routed one.
# For the equivalence check it may instead be a path with % in place of the
# unit, one netlist a unit (build/pnr/<build>/%/%.v for the unit layouts).
NETLIST_requester ?= $(BUILD)/synth/requester/$(TOP_requester).v
NETLIST_bridge ?= $(BUILD)/synth/bridge/$(TOP_bridge).v

# Parameters that a build gives a unit, for the unit's reference
PARAMS_requester_atl_link := HAS_COMPLETER=0
PARAMS_bridge_atl_link := HAS_COMPLETER=1

.PHONY: equiv gls $(addprefix equiv_,$(BUILDS)) $(addprefix gls_,$(BUILDS))
equiv: $(addprefix equiv_,$(BUILDS))
gls: $(addprefix gls_,$(BUILDS))

# A whole netlist is first split into its units. The top module is checked
# too, with the units as boxes; where NETLIST_<build> names one netlist a
# unit, the top module comes from make synth, as the layout keeps it. Every
# unit is checked even after a failure, and the build passes only if each one
# passed. A unit of the bridge build whose netlist and reference are those of
# a unit that passed in the requester build is not checked twice.
EQUIV_PARTS_requester = $(UNITS_requester) $(TOP_requester)
EQUIV_PARTS_bridge = $(UNITS_bridge) $(TOP_bridge)
equiv_netlist = $(if $(findstring %,$(NETLIST_$(1))),$(if $(filter $(2),$(TOP_$(1))),$(BUILD)/synth/$(1)/units/$(2).v,$(subst %,$(2),$(NETLIST_$(1)))),$(BUILD)/equiv/$(1)/netlist/units/$(2).v)

$(addprefix equiv_,$(BUILDS)): equiv_%:
	@rm -rf $(BUILD)/equiv/$*; mkdir -p $(BUILD)/equiv/$*
	$(if $(findstring %,$(NETLIST_$*)),,mkdir -p $(BUILD)/equiv/$*/netlist; \
	  $(call netlist_json,$(TOP_$*),$(NETLIST_$*),$(BUILD)/equiv/$*/netlist/$(TOP_$*).json); \
	  $(PYTHON) syn/netlist_units.py $(NETLIST_$*) $(BUILD)/equiv/$*/netlist/$(TOP_$*).json --top $(TOP_$*) \
	  --units $(subst $(space),$(comma),$(UNITS_$*)) --out $(BUILD)/equiv/$*/netlist)
	@$(MAKE) --no-print-directory -k $(addprefix equiv_$*_,$(EQUIV_PARTS_$*)) || true
	@echo "equivalence of the $* build, unit by unit:"; failed=0; \
	  for unit in $(EQUIV_PARTS_$*); do \
	    result=$(BUILD)/equiv/$*/$$unit/result.txt; \
	    if [ -f $$result ]; then cat $$result; else echo "$$unit not run"; fi; \
	    grep -q ' exit 0,\| as in ' $$result 2>/dev/null || failed=1; \
	  done; exit $$failed

define equiv_unit_rule
.PHONY: equiv_$(1)_$(2)
equiv_$(1)_$(2):
	@if [ "$(1)" = bridge ] && [ -f $(BUILD)/equiv/requester/$(2)/passed ] && \
	  cmp -s $(call equiv_netlist,$(1),$(2)) $(BUILD)/equiv/requester/$(2)/in/net.v && \
	  cmp -s $(BUILD)/synth/$(1)/reference/$(2).v $(BUILD)/equiv/requester/$(2)/in/ref.v && \
	  (cd $(BUILD)/equiv/requester/$(2) && sha256sum --quiet -c passed); then \
	  mkdir -p $(BUILD)/equiv/$(1)/$(2); \
	  echo "$(2) as in the requester build, proved there" | tee $(BUILD)/equiv/$(1)/$(2)/result.txt; \
	else $(MAKE) --no-print-directory equiv_run_$(1)_$(2); fi

.PHONY: equiv_run_$(1)_$(2)
equiv_run_$(1)_$(2):
	$$(call unit_equivalence,$(2),$(call equiv_netlist,$(1),$(2)),$(BUILD)/synth/$(1)/reference,$(BUILD)/equiv/$(1)/$(2))
endef
$(foreach build,$(BUILDS),$(foreach unit,$(EQUIV_PARTS_$(build)),$(eval $(call equiv_unit_rule,$(build),$(unit)))))

$(addprefix gls_,$(BUILDS)): gls_%:
	$(call netlist_sim,gls_$*,$(TOP_$*),$(NETLIST_$*))

# cocotb tests
#
# A unit testbench lives in dv/unit/<unit>/ with a fragment unit.mk that
# defines the target test_unit_<unit>. The top-level testbench in dv/tb/ has
# fragments *.mk that add their targets to TB_TESTS. Each target runs cocotb
# through $(call cocotb_run,NAME,TOPLEVEL,FILELIST,TEST_MODULE,TEST_DIRS,EXTRA,SHARED),
# where EXTRA holds options that both simulators take (-f lists, -G parameters,
# -D defines) and TEST_DIRS the Python folders of the test. Targets that give
# the same SHARED name reuse one Verilator model, which takes minutes to build.
# However a target runs its tests, the summary reads every cocotb results file
# (results*.xml) that the target wrote under $(BUILD).
COCOTB_LIB_DIR := $(shell cocotb-config --lib-dir 2>/dev/null)
COCOTB_SHARE := $(shell cocotb-config --share 2>/dev/null)
COCOTB_ENV = PYGPI_PYTHON_BIN="$(shell cocotb-config --python-bin)" \
  GPI_USERS="$(shell cocotb-config --libpython);$(shell cocotb-config --pygpi-entry-point)" \
  COCOTB_RANDOM_SEED=$(SEED) ATL_SEED=$(SEED)

empty :=
space := $(empty) $(empty)
comma := ,
cocotb_results = $(BUILD)/cocotb/$(1)/results.xml
cocotb_pythonpath = $(subst $(space),:,$(abspath $(1))):$(ROOT)/dv$(if $(PYTHONPATH),:$(PYTHONPATH))

VERILATOR_TEST_FLAGS := --vpi --public-flat-rw --prefix Vtop --timescale 1ns/1ps --assert \
  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  -CFLAGS -O1 $(if $(ATL_COVERAGE),--coverage-line --coverage-user --output-split-cfuncs 1000)

# Registers and RAM models start from random values, as silicon does, so
# every Verilator run is already a random-start run
MODEL_BUILD ?= $(BUILD)
verilator_model = $(MODEL_BUILD)/verilator/$(or $(2),$(1))

# Targets that share a model may run at once, so the build is locked. Under
# make coverage the C++ compile takes its jobs from the calling make (MODEL_JOBS
# empty), and every run goes through SIM_CMD_PREFIX, which names its data file.
# Code that runs once at start-up is compiled without optimization, to shorten
# the compile of the large coverage models.
MODEL_JOBS ?= -j$(JOBS)

define verilator_build
	@mkdir -p $(1)
	flock $(1)/.lock -c 'verilator -cc --exe -Mdir $(1) --top-module $(2) -o $(2) $(VERILATOR_TEST_FLAGS) \
	  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	  $(COCOTB_SHARE)/lib/verilator/verilator.cpp -f $(3) $(4) && \
	  $(MAKE) --no-print-directory -s -C $(1) -f Vtop.mk $(MODEL_JOBS) OPT_SLOW=-O0 > /dev/null'
endef

define cocotb_verilator
	@rm -f $(call cocotb_results,$(1)); mkdir -p $(dir $(call cocotb_results,$(1)))
	$(call verilator_build,$(call verilator_model,$(1),$(7)),$(2),$(3),$(6))
	cd $(call verilator_model,$(1),$(7)) && $(COCOTB_ENV) COCOTB_TOPLEVEL=$(2) COCOTB_TEST_MODULES=$(4) \
	  COCOTB_RESULTS_FILE=$(call cocotb_results,$(1)) PYTHONPATH=$(call cocotb_pythonpath,$(5)) \
	  $(SIM_CMD_PREFIX) ./$(2) +verilator+rand+reset+2 +verilator+seed+$(SEED)
	$(PYTHON) dv/test_summary.py --check $(call cocotb_results,$(1))
endef

cocotb_run = $(call cocotb_$(SIM),$(1),$(2),$(3),$(4),$(5),$(6),$(7))

# $(call random_init,MODULE) gives the options that start MODULE from random
# values on the chosen simulator
random_init = $(call random_init_$(SIM),$(1))
random_init_verilator :=

# Unit runners that build their own models put them under $(BUILD) too
BUILD_DIR ?= $(BUILD)

UNIT_TESTS := $(patsubst dv/unit/%/unit.mk,test_unit_%,$(wildcard dv/unit/*/unit.mk))
-include $(wildcard dv/unit/*/unit.mk)
TB_TESTS :=
-include $(wildcard dv/tb/*.mk)
TESTS := $(UNIT_TESTS) $(TB_TESTS)

# Test targets run in parallel, each with a build folder of its own, so the
# results files under it are its own. Verilator models stay shared under
# $(BUILD)/verilator. Every target runs even after a failure, and the summary
# decides. A target that runs past TEST_TIMEOUT seconds is stopped and counts
# as failed. The longest targets are started first. Under a parallel make
# (make -j lint test coverage) the runs take their slots from its pool instead.
TEST_JOBS ?= $(shell nproc)
job_pool = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(1))
TEST_TIMEOUT ?= 3600
TEST_FIRST := perf_bridge timeout_window idle_target perf test_health test_review
TEST_ORDER = $(foreach target,$(TEST_FIRST),$(filter $(target),$(TESTS))) $(filter-out $(TEST_FIRST),$(TESTS))

test:
	@rm -rf $(RESULTS); mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory $(call job_pool,$(TEST_JOBS)) -k $(addprefix test_run_,$(TEST_ORDER)) || true
	@$(PYTHON) dv/test_summary.py $(RESULTS) $(TESTS)

test_run_%:
	@mkdir -p $(RESULTS)/$*; rm -rf $(BUILD)/tests/$*/cocotb; touch $(RESULTS)/$*.start; sleep 1; \
	timeout $(TEST_TIMEOUT) $(MAKE) --no-print-directory BUILD=$(BUILD)/tests/$* MODEL_BUILD=$(BUILD) $* \
	  > $(RESULTS)/$*.log 2>&1 || touch $(RESULTS)/$*.failed; \
	touch $(RESULTS)/$*.end; \
	$(PYTHON) dv/test_summary.py --collect $(RESULTS)/$*.start $(RESULTS)/$* $(BUILD)/tests/$*; \
	echo "== $* $$(test -e $(RESULTS)/$*.failed && echo failed || echo done)," \
	  "$$(( $$(stat -c %Y $(RESULTS)/$*.end) - $$(stat -c %Y $(RESULTS)/$*.start) )) s, log $(RESULTS)/$*.log"

-include dv/coverage/coverage.mk

# Formal proofs
-include dv/formal/formal.mk

# Protocol models (outside CI); dv/murphi/model.mk adds its targets to MODELS
MODELS :=
-include dv/murphi/model.mk
-include dv/mutants/mutants.mk

model: $(MODELS)
	@test -n "$(MODELS)" || { echo "no protocol model found"; exit 1; }

clean:
	rm -rf $(BUILD)

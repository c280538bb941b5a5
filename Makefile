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

# Simulator, synthesis and layout commands
include $(ROOT)/tools/flow.mk

# SIM selects the simulator of the cocotb tests: verilator, or the one that
# tools/flow.mk names. Coverage always runs on Verilator.
SIM ?= $(DEFAULT_SIM)

.PHONY: all lint test elab model clean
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
	$(call synth_lint,$(TOP_$*),$(FLIST_$*),atl_clock_gate)

# Full-size synthesis and timing of each build
.PHONY: synth $(addprefix synth_,$(BUILDS))
synth: $(addprefix synth_,$(BUILDS))

$(addprefix synth_,$(BUILDS)): synth_%:
	$(call synth,$(TOP_$*),$(FLIST_$*),$(BUILD)/synth/$*)

# cocotb tests
#
# A unit testbench lives in dv/unit/<unit>/ with a fragment unit.mk that
# defines the target test_unit_<unit>. The top-level testbench in dv/tb/ has a
# fragment tb.mk that adds its targets to TB_TESTS. Each target runs cocotb
# through $(call cocotb_run,NAME,TOPLEVEL,FILELIST,TEST_MODULE,TEST_DIR,EXTRA),
# where EXTRA holds simulator options such as -G parameters or -D defines that
# both simulators take. However a target runs its tests, the summary reads
# every cocotb results file (results*.xml) that the target wrote in the tree.
COCOTB_LIB_DIR := $(shell cocotb-config --lib-dir 2>/dev/null)
COCOTB_SHARE := $(shell cocotb-config --share 2>/dev/null)
COCOTB_ENV = PYGPI_PYTHON_BIN="$(shell cocotb-config --python-bin)" \
  GPI_USERS="$(shell cocotb-config --libpython);$(shell cocotb-config --pygpi-entry-point)" \
  COCOTB_RANDOM_SEED=$(SEED)

cocotb_results = $(BUILD)/cocotb/$(1)/results.xml
cocotb_pythonpath = $(abspath $(1)):$(ROOT)/dv$(if $(PYTHONPATH),:$(PYTHONPATH))

VERILATOR_TEST_FLAGS := --vpi --public-flat-rw --prefix Vtop --timescale 1ns/1ps --assert \
  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  -CFLAGS -O1 $(if $(ATL_COVERAGE),--coverage --coverage-max-width 1024)

# Registers and RAM models start from random values, as silicon does
define cocotb_verilator
	@rm -f $(call cocotb_results,$(1)); mkdir -p $(BUILD)/verilator/$(1) $(dir $(call cocotb_results,$(1)))
	verilator -cc --exe -Mdir $(BUILD)/verilator/$(1) --top-module $(2) -o $(2) $(VERILATOR_TEST_FLAGS) \
	  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	  $(COCOTB_SHARE)/lib/verilator/verilator.cpp -f $(3) $(6)
	$(MAKE) --no-print-directory -s -C $(BUILD)/verilator/$(1) -f Vtop.mk -j$(JOBS) > /dev/null
	cd $(BUILD)/verilator/$(1) && $(COCOTB_ENV) COCOTB_TOPLEVEL=$(2) COCOTB_TEST_MODULES=$(4) \
	  COCOTB_RESULTS_FILE=$(call cocotb_results,$(1)) PYTHONPATH=$(call cocotb_pythonpath,$(5)) \
	  ./$(2) +verilator+rand+reset+2 +verilator+seed+$(SEED)
	$(PYTHON) dv/test_summary.py --check $(call cocotb_results,$(1))
endef

cocotb_run = $(call cocotb_$(SIM),$(1),$(2),$(3),$(4),$(5),$(6))

UNIT_TESTS := $(patsubst dv/unit/%/unit.mk,test_unit_%,$(wildcard dv/unit/*/unit.mk))
-include $(wildcard dv/unit/*/unit.mk)
-include $(wildcard dv/tb/tb.mk)
TB_TESTS ?= $(if $(wildcard dv/tb/tb.mk),test_top)
TESTS := $(UNIT_TESTS) $(TB_TESTS)

# Every test target runs even after a failure, and the summary decides
test:
	@rm -rf $(RESULTS); mkdir -p $(RESULTS)
	@for target in $(TESTS); do \
	  echo "== $$target"; \
	  mkdir -p $(RESULTS)/$$target; touch $(RESULTS)/$$target.start; sleep 1; \
	  $(MAKE) --no-print-directory $$target || touch $(RESULTS)/$$target.failed; \
	  $(PYTHON) dv/test_summary.py --collect $(RESULTS)/$$target.start $(RESULTS)/$$target $(sort $(ROOT) $(BUILD)); \
	done
	@$(PYTHON) dv/test_summary.py $(RESULTS) $(TESTS)

# Protocol models (outside CI); dv/murphi/model.mk adds its targets to MODELS
MODELS :=
-include dv/murphi/model.mk
-include dv/mutants/mutants.mk

model: $(MODELS)
	@test -n "$(MODELS)" || { echo "no protocol model found"; exit 1; }

clean:
	rm -rf $(BUILD)

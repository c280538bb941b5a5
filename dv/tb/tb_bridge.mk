# Top-level tests of the bridge build, power, reset, registers and the idle target

IDLE_WINDOW ?= 50000
IDLE_BUILD = $(BUILD)/tb_idle

.PHONY: test_bridge test_power test_reset test_reset_bridge test_reset_requester test_regs
.PHONY: idle_target perf_bridge

test_bridge:
	$(call tb_run,tb_bridge,bridge,test_bridge)

test_power:
	$(call tb_run,tb_power,bridge,test_power)

test_regs:
	$(call tb_run,tb_regs,bridge,test_regs)

test_reset: test_reset_bridge test_reset_requester

test_reset_bridge:
	$(call tb_run,tb_reset_bridge,bridge,test_reset)

test_reset_requester: COCOTB_ENV += ATL_TOP=$(TOP_requester)
test_reset_requester:
	$(call tb_run,tb_reset_requester,requester,test_reset)

perf_bridge:
	$(call tb_run,tb_perf_bridge,bridge,test_perf_bridge)

# Toggle coverage needs Verilator, and only the table, timer and reorder units
# are covered to keep the build short. Each build and seed is run twice, once
# ending where the idle window starts and once after it, so the difference is
# what toggled while idle. The first short run of a build builds its model, and
# the other runs of that build then go side by side in make's job pool. Every
# case is run before the target fails.
IDLE_TOPS ?= $(TOP_requester) $(TOP_bridge)
IDLE_SEEDS ?= 1 2
IDLE_FIRST_SEED = $(firstword $(IDLE_SEEDS))
IDLE_CASES = $(foreach top,$(IDLE_TOPS),$(foreach seed,$(IDLE_SEEDS),$(top).seed$(seed)))

# $(call idle_run,TOP,SEED,WINDOW,NAME)
idle_run = $(PYTHON) dv/tb/run_bridge.py --top $(1) --build $(IDLE_BUILD) --seed $(2) --module test_idle \
  --toggle --toggle-control dv/tb/idle_toggle.vlt --run-dir $(IDLE_BUILD)/$(4) \
  --env ATL_IDLE_WINDOW=$(3) ATL_IDLE_REPORT=$(abspath $(IDLE_BUILD))/$(4).json --coverage-file $(IDLE_BUILD)/$(4).dat

idle_top = $(firstword $(subst .seed, ,$(1)))
idle_seed = $(lastword $(subst .seed, ,$(1)))

# A run that fails leaves NAME.failed, which the target reads at its end
define idle_rules
.PHONY: idle_run_$(1).before idle_run_$(1).after idle_case_$(1)
idle_run_$(1).before: $(if $(filter $(IDLE_FIRST_SEED),$(call idle_seed,$(1))),,idle_run_$(call idle_top,$(1)).seed$(IDLE_FIRST_SEED).before)
	@mkdir -p $(IDLE_BUILD)/$(1).before; rm -f $(IDLE_BUILD)/$(1).before.failed
	$(call idle_run,$(call idle_top,$(1)),$(call idle_seed,$(1)),0,$(1).before) \
	  $(if $(filter $(IDLE_FIRST_SEED),$(call idle_seed,$(1))),,--no-build) || touch $(IDLE_BUILD)/$(1).before.failed
idle_run_$(1).after: idle_run_$(call idle_top,$(1)).seed$(IDLE_FIRST_SEED).before
	@mkdir -p $(IDLE_BUILD)/$(1).after; rm -f $(IDLE_BUILD)/$(1).after.failed
	$(call idle_run,$(call idle_top,$(1)),$(call idle_seed,$(1)),$(IDLE_WINDOW),$(1).after) --no-build \
	  || touch $(IDLE_BUILD)/$(1).after.failed
idle_case_$(1): idle_run_$(1).before idle_run_$(1).after
	@rm -f $(IDLE_BUILD)/$(1).failed
	@if [ ! -e $(IDLE_BUILD)/$(1).before.failed -a ! -e $(IDLE_BUILD)/$(1).after.failed ] && \
	  $(PYTHON) dv/tb/atl_toggle.py --top $(call idle_top,$(1)) $(IDLE_BUILD)/$(1).before.dat $(IDLE_BUILD)/$(1).after.dat \
	    --before-report $(IDLE_BUILD)/$(1).before.json --after-report $(IDLE_BUILD)/$(1).after.json \
	    --window $(IDLE_WINDOW); \
	then echo "idle_target: $(1) passed"; else touch $(IDLE_BUILD)/$(1).failed; echo "idle_target: $(1) failed"; fi
endef
$(foreach case,$(IDLE_CASES),$(eval $(call idle_rules,$(case))))

idle_target: $(addprefix idle_case_,$(IDLE_CASES))
	@failed=$$(cd $(IDLE_BUILD) && for case in $(IDLE_CASES); do test -e $$case.failed && echo $$case; done); \
	if [ -n "$$failed" ]; then echo "idle_target failed:" $$failed; exit 1; fi; \
	echo "idle_target: every case passed ($(IDLE_CASES))"

TB_TESTS += test_bridge test_power test_reset_bridge test_reset_requester test_regs perf_bridge
TB_TESTS += idle_target

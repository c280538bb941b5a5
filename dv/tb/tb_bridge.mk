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
# what toggled while idle. Every case is run before the target fails.
IDLE_TOPS ?= $(TOP_requester) $(TOP_bridge)
IDLE_SEEDS ?= 1 2

# $(call idle_run,TOP,SEED,WINDOW,NAME)
idle_run = $(PYTHON) dv/tb/run_bridge.py --top $(1) --build $(IDLE_BUILD) --seed $(2) --module test_idle \
  --toggle --toggle-control dv/tb/idle_toggle.vlt \
  --env ATL_IDLE_WINDOW=$(3) ATL_IDLE_REPORT=$(abspath $(IDLE_BUILD))/$(4).json --coverage-file $(IDLE_BUILD)/$(4).dat

idle_target:
	@failed=; for top in $(IDLE_TOPS); do build=; for seed in $(IDLE_SEEDS); do \
	  name=$$top.seed$$seed; echo "idle_target: $$top, seed $$seed"; \
	  if $(call idle_run,$$top,$$seed,0,$$name.before) $$build && \
	    $(call idle_run,$$top,$$seed,$(IDLE_WINDOW),$$name.after) --no-build && \
	    $(PYTHON) dv/tb/atl_toggle.py --top $$top $(IDLE_BUILD)/$$name.before.dat $(IDLE_BUILD)/$$name.after.dat \
	      --before-report $(IDLE_BUILD)/$$name.before.json --after-report $(IDLE_BUILD)/$$name.after.json \
	      --window $(IDLE_WINDOW); \
	  then echo "idle_target: $$top, seed $$seed passed"; else failed="$$failed $$name"; fi; build=--no-build; \
	done; done; \
	if [ -n "$$failed" ]; then echo "idle_target failed:$$failed"; exit 1; fi

TB_TESTS += test_bridge test_power test_reset_bridge test_reset_requester test_regs perf_bridge
TB_TESTS += idle_target

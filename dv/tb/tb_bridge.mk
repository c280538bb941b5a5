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
# are covered to keep the build short. The same run is made twice, once ending
# where the idle window starts and once after it, so the difference is what
# toggled while idle.
IDLE_RUN = $(PYTHON) dv/tb/run_bridge.py --build $(IDLE_BUILD) --seed $(SEED) --module test_idle \
  --toggle --toggle-control dv/tb/idle_toggle.vlt

idle_target:
	$(IDLE_RUN) --env ATL_IDLE_WINDOW=0 ATL_IDLE_REPORT=$(abspath $(IDLE_BUILD))/idle_before.json \
	  --coverage-file $(IDLE_BUILD)/idle_before.dat
	$(IDLE_RUN) --no-build --env ATL_IDLE_WINDOW=$(IDLE_WINDOW) ATL_IDLE_REPORT=$(abspath $(IDLE_BUILD))/idle_after.json \
	  --coverage-file $(IDLE_BUILD)/idle_after.dat
	$(PYTHON) dv/tb/atl_toggle.py $(IDLE_BUILD)/idle_before.dat $(IDLE_BUILD)/idle_after.dat \
	  --before-report $(IDLE_BUILD)/idle_before.json --after-report $(IDLE_BUILD)/idle_after.json \
	  --window $(IDLE_WINDOW)

TB_TESTS += test_bridge test_power test_reset_bridge test_reset_requester test_regs perf_bridge
TB_TESTS += idle_target

# Top-level tests of the bridge build, power, reset, registers and the idle target

TB3_BUILD ?= build/tb3
TB3_SEED ?= 1
TB3_PYTHON ?= python3
TB3_RUN = $(TB3_PYTHON) dv/tb/run_bridge.py --build $(TB3_BUILD) --seed $(TB3_SEED)
IDLE_WINDOW ?= 50000

.PHONY: test_bridge test_power test_reset test_regs idle_target perf_bridge

test_bridge:
	$(TB3_RUN) --module test_bridge

test_power:
	$(TB3_RUN) --module test_power

test_reset:
	$(TB3_RUN) --module test_reset --top atl_bridge_top
	$(TB3_RUN) --module test_reset --top atl_requester_top

test_regs:
	$(TB3_RUN) --module test_regs

# The same run twice with toggle coverage, once ending where the idle window
# starts and once after it, so the difference is what toggled while idle
idle_target:
	$(TB3_RUN) --toggle --module test_idle --env ATL_IDLE_WINDOW=0 \
	  --coverage-file $(TB3_BUILD)/idle_before.dat
	$(TB3_RUN) --toggle --no-build --module test_idle --env ATL_IDLE_WINDOW=$(IDLE_WINDOW) \
	  --coverage-file $(TB3_BUILD)/idle_after.dat
	$(TB3_PYTHON) dv/tb/atl_toggle.py $(TB3_BUILD)/idle_before.dat $(TB3_BUILD)/idle_after.dat

perf_bridge:
	$(TB3_RUN) --module test_perf_bridge

TB_TESTS += test_bridge test_power test_reset test_regs

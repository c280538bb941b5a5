# Top-level cocotb tests of the requester build

TB_DIR ?= dv/tb
TB_BUILD ?= build/tb
TB_SEED ?= 1
TB_PYTHON ?= python3

.PHONY: test_top test_top_random_init perf test_model

test_model:
	cd dv/model && $(TB_PYTHON) -m pytest -q -p no:cacheprovider

test_top: test_model
	$(TB_PYTHON) $(TB_DIR)/run_top.py --build $(TB_BUILD) --module test_top --seed $(TB_SEED)
	$(TB_PYTHON) $(TB_DIR)/run_top.py --build $(TB_BUILD) --module test_top --seed $(TB_SEED) \
	  --random-init --testcase test_random_traffic

perf:
	$(TB_PYTHON) $(TB_DIR)/run_top.py --build $(TB_BUILD) --module test_perf --seed $(TB_SEED)

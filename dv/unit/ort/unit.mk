# Unit tests of the tag table and the response matcher
BUILD_DIR ?= build
UNIT_ORT_SIM ?= verilator

.PHONY: test_unit_ort
test_unit_ort:
	python3 dv/unit/ort/run.py --sim $(UNIT_ORT_SIM) --num-tags 64 --build-dir $(BUILD_DIR)/unit_ort
	python3 dv/unit/ort/run.py --sim $(UNIT_ORT_SIM) --num-tags 8 --build-dir $(BUILD_DIR)/unit_ort
	python3 dv/unit/ort/run.py --sim $(UNIT_ORT_SIM) --num-tags 512 --build-dir $(BUILD_DIR)/unit_ort \
	  --testcase test_short_random_events

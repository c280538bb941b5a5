# atl_completer unit tests
UNIT_COMPLETER_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
PYTHON ?= python3
BUILD_DIR ?= build

.PHONY: test_unit_completer
test_unit_completer:
	$(PYTHON) $(UNIT_COMPLETER_DIR)run.py --build-dir $(BUILD_DIR)/unit_completer

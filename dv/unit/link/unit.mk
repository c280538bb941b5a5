# atl_link unit tests
UNIT_LINK_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
PYTHON ?= python3
BUILD_DIR ?= build

.PHONY: test_unit_link
test_unit_link:
	$(PYTHON) $(UNIT_LINK_DIR)run.py --build-dir $(BUILD_DIR)/unit_link

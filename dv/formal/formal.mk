# Proofs of the tag lifecycle in the outstanding-request table at 8 tags

FORMAL_TASKS := safety progress
FORMAL_DIR := $(BUILD)/formal

.PHONY: formal $(addprefix formal_,$(FORMAL_TASKS))
formal: $(addprefix formal_,$(FORMAL_TASKS))

# An undecided proof ends with a non-zero status, so it fails the target
$(addprefix formal_,$(FORMAL_TASKS)): formal_%:
	@mkdir -p $(FORMAL_DIR)
	cd $(ROOT)/dv/formal && sby -f -d $(FORMAL_DIR)/ort_$* atl_ort.sby $* > $(FORMAL_DIR)/ort_$*.log 2>&1 || \
	  { grep -E 'summary|failed assertion|ERROR' $(FORMAL_DIR)/ort_$*.log; exit 1; }
	@grep -E 'summary: (Elapsed clock|successful)|DONE' $(FORMAL_DIR)/ort_$*.log

# Proofs of the outstanding-request table, the reorder buffer, the completer and
# the gated flop bank

FORMAL_DIR := $(BUILD)/formal

# The longest task comes first, so that with -j2 the others run beside it
FORMAL_TASKS := rob_safety ort_safety ort_progress ort_gates rob_progress rob_gates \
  completer_drain completer_gates gated_bank_gates

.PHONY: formal $(addprefix formal_,$(FORMAL_TASKS))
formal: $(addprefix formal_,$(FORMAL_TASKS))

# Each target formal_<unit>_<task> runs one task of dv/formal/atl_<unit>.sby. A
# failed, undecided or timed-out proof ends with a non-zero status, so it fails
# the target.
formal_task = $(lastword $(subst _, ,$(1)))
formal_unit = $(patsubst %_$(call formal_task,$(1)),%,$(1))

$(addprefix formal_,$(FORMAL_TASKS)): formal_%:
	@mkdir -p $(FORMAL_DIR)
	cd $(ROOT)/dv/formal && sby -f -d $(FORMAL_DIR)/$* atl_$(call formal_unit,$*).sby \
	  $(call formal_task,$*) > $(FORMAL_DIR)/$*.log 2>&1 || \
	  { grep -E 'summary|failed assertion|ERROR' $(FORMAL_DIR)/$*.log; exit 1; }
	@grep -E 'summary: (Elapsed clock|successful)|DONE' $(FORMAL_DIR)/$*.log

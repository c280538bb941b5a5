# Proofs of the outstanding-request table, the reorder buffer, the completer,
# the gated flop bank and the clock gate enables

FORMAL_DIR := $(BUILD)/formal

# The longest task comes first, so that with -j2 the others run beside it
FORMAL_TASKS := rob_safety rob_returns ort_safety ort_progress rob_progress rob_reach completer_drain \
  gated_bank_gates
GATE_TASKS := rob_gates timeout_gates health_gates completer_gates completer_timer_gates ort_gates

.PHONY: formal formal_gate_mutants $(addprefix formal_,$(FORMAL_TASKS) $(GATE_TASKS))
formal: $(addprefix formal_,$(FORMAL_TASKS) $(GATE_TASKS))

# Each target formal_<unit>_<task> runs one task of dv/formal/atl_<unit>.sby, and
# each gate proof formal_<unit>_gates runs dv/formal/atl_<unit>_gates.sby. A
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

$(addprefix formal_,$(GATE_TASKS)): formal_%:
	@mkdir -p $(FORMAL_DIR)
	cd $(ROOT)/dv/formal && sby -f -d $(FORMAL_DIR)/$* atl_$*.sby > $(FORMAL_DIR)/$*.log 2>&1 || \
	  { grep -E 'summary|failed assertion|ERROR' $(FORMAL_DIR)/$*.log; exit 1; }
	@grep -E 'summary: (Elapsed clock|successful)|DONE' $(FORMAL_DIR)/$*.log

# Deliberate gate-decode bugs, each on a copy; fails unless every row is caught
formal_gate_mutants:
	$(PYTHON) $(ROOT)/dv/formal/gate_mutants.py --build-dir $(FORMAL_DIR)/gate_mutants \
	  -j $(MUTANT_JOBS)

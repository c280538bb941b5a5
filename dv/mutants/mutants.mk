# Mutant runs, each on a copy of the design under $(BUILD)/mutants

MUTANT_TABLES ?= dv/mutants/mutants.tsv dv/mutants/placed.tsv
MUTANT_IDS ?=
MUTANT_UNITS ?=
MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 3600
MUTANT_RUN = $(PYTHON) dv/mutants/run.py $(addprefix --table ,$(MUTANT_TABLES)) \
  --build-dir $(BUILD)/mutants --timeout $(MUTANT_TIMEOUT) \
  -j $(MUTANT_JOBS) --make-arg SIM=$(SIM) --make-arg SEED=$(SEED) $(addprefix --unit ,$(MUTANT_UNITS)) \
  $(MUTANT_IDS)

.PHONY: mutants mutants_apply

mutants:
	$(MUTANT_RUN)

# Copy and patch only, to check that every row still applies
mutants_apply:
	$(MUTANT_RUN) --dry-run

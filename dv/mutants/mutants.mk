# Planted one-line faults, each run against its unit test
MUTANT_JOBS ?= $(JOBS)
MUTANT_TIMEOUT ?= 900
# Rows to run, all of the units in CI when empty
MUTANT_IDS ?=

.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

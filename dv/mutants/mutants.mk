# Planted one-line faults, each run against its unit test
MUTANT_JOBS ?= $(shell $(PYTHON) -c 'import os; print(max(1, os.cpu_count() // 2))')
MUTANT_TIMEOUT ?= 900

.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

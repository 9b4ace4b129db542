UNIT_TESTS += model
test-model:
	@$(call RECORD,model,$(PYTHON) -m dv.unit.model.selftest)

UNIT_TESTS += chest
test-chest:
	@$(call RECORD,chest,$(PYTHON) dv/unit/chest/gen.py --out $(BUILD)/chest && $(call SIM_RUN,dv/unit/chest/files.f,tb_ane_chest,1,+VEC_DIR=$(BUILD)/chest))

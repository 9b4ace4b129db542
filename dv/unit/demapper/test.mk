UNIT_TESTS += demapper
test-demapper:
	@$(call RECORD,demapper,$(PYTHON) dv/unit/demapper/gen.py --out $(BUILD)/demapper && $(call SIM_RUN,dv/unit/demapper/files.f,tb_ane_demapper,1,+VEC_DIR=$(BUILD)/demapper))

UNIT_TESTS += mmse
test-mmse:
	@$(call RECORD,mmse,$(PYTHON) dv/unit/mmse/gen.py --out $(BUILD)/mmse && $(call SIM_RUN,dv/unit/mmse/files.f,tb_ane_mmse,1,+VEC_DIR=$(BUILD)/mmse))

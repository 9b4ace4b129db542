UNIT_TESTS += feeder
test-feeder:
	@$(call RECORD,feeder,$(PYTHON) dv/unit/feeder/gen.py --out $(BUILD)/feeder && $(call SIM_RUN,dv/unit/feeder/files.f,tb_ane_feeder,1,+VEC_DIR=$(BUILD)/feeder $(call SIM_RANDOM_STATE,1,ane_feeder)))

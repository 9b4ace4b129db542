UNIT_TESTS += common_math
test-common_math:
	@$(call RECORD,common_math,$(PYTHON) dv/unit/common_math/gen.py --out $(BUILD)/common_math && $(call SIM_RUN,dv/unit/common_math/files.f,tb_ane_math,1,+VEC_DIR=$(BUILD)/common_math $(call SIM_RANDOM_STATE,1,ane_recip) $(call SIM_RANDOM_STATE,1,ane_cordic_vec) $(call SIM_RANDOM_STATE,1,ane_cordic_rot)))

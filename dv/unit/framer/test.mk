UNIT_TESTS += framer
test-framer:
	@$(call RECORD,framer,$(PYTHON) dv/unit/framer/gen.py --out $(BUILD)/framer && $(call SIM_RUN,dv/unit/framer/files.f,tb_ane_llr_framer,1,+VEC_DIR=$(BUILD)/framer))

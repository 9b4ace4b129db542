UNIT_TESTS += symbuf
test-symbuf:
	@$(call RECORD,symbuf,$(PYTHON) dv/unit/symbuf/gen.py --out $(BUILD)/symbuf && $(call SIM_RUN,dv/unit/symbuf/files.f,tb_ane_symbuf,1,+VEC_DIR=$(BUILD)/symbuf) && $(call SIM_RUN,dv/unit/symbuf_track/files.f,tb_ane_symbuf_track,1,+VEC_DIR=$(BUILD)/symbuf))

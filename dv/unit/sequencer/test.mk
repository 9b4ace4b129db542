UNIT_TESTS += sequencer
test-sequencer:
	@$(call RECORD,sequencer,$(PYTHON) dv/unit/sequencer/gen.py --out $(BUILD)/sequencer && $(call SIM_RUN,dv/unit/sequencer/files.f,tb_ane_sequencer,1,+VEC_DIR=$(BUILD)/sequencer))

UNIT_TESTS += tracker
test-tracker:
	@$(call RECORD,tracker,$(PYTHON) dv/unit/tracker/gen.py --out $(BUILD)/tracker && $(call SIM_RUN,dv/unit/tracker/files.f,tb_ane_pilot_track,1,+VEC_DIR=$(BUILD)/tracker))

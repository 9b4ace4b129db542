UNIT_TESTS += tracker
test-tracker:
	@$(call RECORD,tracker,$(PYTHON) dv/unit/tracker/gen.py --out $(BUILD)/tracker && $(call SIM_RUN,dv/unit/tracker/files.f,tb_ane_pilot_track,1,+VEC_DIR=$(BUILD)/tracker))

# The tracker's share of the EVM in the model (a report, not a test)
.PHONY: study-tracker
study-tracker:
	@mkdir -p $(BUILD)/study_tracker
	$(PYTHON) dv/unit/tracker/study.py one_stream.bpsk_80 one_stream.mixed_80 one_stream.mixed_160 \
	  accuracy | tee $(abspath $(BUILD))/study_tracker/report.txt

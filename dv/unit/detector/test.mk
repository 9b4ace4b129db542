UNIT_TESTS += detector
test-detector:
	@$(call RECORD,detector,$(PYTHON) dv/unit/detector/gen.py --out $(BUILD)/detector && $(call SIM_RUN,dv/unit/detector/files.f,tb_ane_detector,1,+VEC_DIR=$(BUILD)/detector))

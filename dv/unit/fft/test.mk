UNIT_TESTS += fft
test-fft:
	@$(call RECORD,fft,$(PYTHON) dv/unit/fft/gen.py --out $(BUILD)/fft && $(call SIM_RUN,dv/unit/fft/files.f,tb_ane_fft,1,+VEC_DIR=$(BUILD)/fft $(call SIM_RANDOM_STATE,1,ane_fft)))

UNIT_TESTS += inverter
test-inverter:
	@$(call RECORD,inverter,$(PYTHON) dv/unit/inverter/gen.py --out $(BUILD)/inverter && $(call SIM_RUN,dv/unit/inverter/files.f,tb_ane_herm_inv,1,+VEC_DIR=$(BUILD)/inverter))

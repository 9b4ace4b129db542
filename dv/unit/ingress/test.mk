UNIT_TESTS += ingress
INGRESS_RUN = $(PYTHON) dv/unit/ingress/gen.py --bw $(1) --out $(BUILD)/ingress/bw$(1) && $(call SIM_RUN,dv/unit/ingress/files.f,tb_ane_ingress,1,+VEC_DIR=$(BUILD)/ingress/bw$(1) $(call SIM_RANDOM_STATE,1,ane_ingress) $(call SIM_RANDOM_STATE,1,ane_ingress_power))
test-ingress:
	@$(call RECORD,ingress,$(call INGRESS_RUN,80) && $(call INGRESS_RUN,320))

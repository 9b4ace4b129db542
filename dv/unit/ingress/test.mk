UNIT_TESTS += ingress
# $(call INGRESS_RUN,bandwidth,run name,generator options)
INGRESS_RUN = $(PYTHON) dv/unit/ingress/gen.py --bw $(1) $(3) --out $(BUILD)/ingress/$(2) && $(call SIM_RUN,dv/unit/ingress/files.f,tb_ane_ingress,1,+VEC_DIR=$(BUILD)/ingress/$(2) $(call SIM_RANDOM_STATE,1,ane_ingress) $(call SIM_RANDOM_STATE,1,ane_ingress_power))

# Fixed carriers, then a change in the packet from 80 to 160 and from 320 to 80 MHz
test-ingress:
	@$(call RECORD,ingress,$(call INGRESS_RUN,80,bw80,) && $(call INGRESS_RUN,320,bw320,) && \
	$(call INGRESS_RUN,80,bw80_to_160,--switch-to 160) && $(call INGRESS_RUN,320,bw320_to_80,--switch-to 80))

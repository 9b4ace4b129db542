UNIT_TESTS += feeder

# $(call FEEDER_BREAK_RUN,mode,message): the testbench breaks the descriptor
# handshake once, and the run passes only if it fails on that assertion
FEEDER_BREAK_RUN = ! $(call SIM_RUN,dv/unit/feeder/files.f,tb_ane_feeder,1,+VEC_DIR=$(BUILD)/feeder \
	+DESC_BREAK=$(1) $(call SIM_RANDOM_STATE,1,ane_feeder)) > $(BUILD)/feeder/break_$(1).log 2>&1 && \
	grep -q "ane_feeder: descriptor $(2) before it was taken" $(BUILD)/feeder/break_$(1).log && \
	echo "descriptor $(2) on purpose: the assertion fired"

test-feeder:
	@$(call RECORD,feeder,$(PYTHON) dv/unit/feeder/gen.py --out $(BUILD)/feeder && $(call SIM_RUN,dv/unit/feeder/files.f,tb_ane_feeder,1,+VEC_DIR=$(BUILD)/feeder $(call SIM_RANDOM_STATE,1,ane_feeder)) && \
	$(call FEEDER_BREAK_RUN,valid,withdrawn) && $(call FEEDER_BREAK_RUN,payload,changed))

UNIT_TESTS += chan_update

# $(call CHAN_UPDATE_VECTORS,bin delay,seed,options)
CHAN_UPDATE_VECTORS = $(PYTHON) dv/unit/chan_update/gen.py --out $(BUILD)/chan_update/delay_$(1) \
	--y-delay $(1) --seed $(2) $(3)

# The full schedule at the default bin delay, and short ones at 2 and 512
test-chan_update:
	@$(call RECORD,chan_update,$(call CHAN_UPDATE_VECTORS,258,1,) && \
	  $(call CHAN_UPDATE_VECTORS,2,2,--short) && $(call CHAN_UPDATE_VECTORS,512,3,--short) && \
	  $(call SIM_RUN,dv/unit/chan_update/files.f,tb_ane_chan_update,1,+VEC_DIR=$(BUILD)/chan_update \
	  $(call SIM_RANDOM_STATE,1,ane_chan_update)))

UNIT_TESTS += lane_mux lane_mux_both

# $(call LANE_MUX_RUN,plusargs)
LANE_MUX_RUN = $(call SIM_RUN,dv/unit/lane_mux/files.f,tb_ane_lane_mux,1,$(1) \
	$(call SIM_RANDOM_STATE,1,ane_lane_mux))

# $(call LANE_MUX_BOTH_RUN,plusargs,log): one cycle with both sources valid,
# in which the mux's own assertion must fire while the testbench's checks pass
LANE_MUX_BOTH_RUN = ! $(call LANE_MUX_RUN,+INJECT_BOTH $(1)) > $(2) 2>&1 && cat $(2) && \
	grep -q "a_one_source" $(2) && grep -q "PASS tb_ane_lane_mux" $(2) && \
	echo "both sources on purpose: the assertion fired"

test-lane_mux:
	@$(call RECORD,lane_mux,$(call LANE_MUX_RUN,) && \
	  $(call LANE_MUX_BOTH_RUN,,$(BUILD)/lane_mux/both.log))

# The same broken cycle, where the output must also come from one source
test-lane_mux_both:
	@$(call RECORD,lane_mux_both,$(call LANE_MUX_BOTH_RUN,+ONE_SOURCE,$(BUILD)/lane_mux_both/both.log))

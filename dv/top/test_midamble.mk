# Midamble tests: weight timing and latency, throughput, tracking accuracy,
# the header's length limit and corner cases
TOP_TESTS += top_mid_targets_80 top_mid_targets_160 top_mid_targets_320 top_mid_throughput_320 \
	top_mid_accuracy_320 top_mid_doppler_320 top_mid_range_80 top_mid_limit_fast_80 \
	top_mid_limit_slow_80 top_mid_limit_cp8_80 top_mid_limit_cp4_80 top_mid_streams_80 \
	top_mid_streams_320 top_mid_edges_80 top_mid_abort_80 top_mid_stall_80 top_mid_overlap_80 \
	top_mid_cfo_wrap_80

# $(call MID_RUN,folder,case,seed,plusargs): one case in its own folder
MID_RUN = $(PYTHON) -m dv.model.stimulus --case $(2) --out $(1) --cache && \
	$(call SIM_RUN,$(TOP_SIM_F),tb_ane_ofdmrx,$(3),+CASE_DIR=$(1) +RUN_DIR=$(1) $(4))

# One PPDU per CP, each with one midamble: weight time of the MIMO pass and of
# the midamble pass, latency of every data symbol
test-top_mid_targets_80:
	@$(call TOP_CASE,top_mid_targets_80,midamble.timing_80,121,+TARGETS)

test-top_mid_targets_160:
	@$(call TOP_CASE,top_mid_targets_160,midamble.timing_160,122,+TARGETS)

test-top_mid_targets_320:
	@$(call TOP_CASE,top_mid_targets_320,midamble.timing_320,123,+TARGETS)

# Ten PPDUs of 200 symbols back to back, 4x4 4096-QAM with M = 16: no sample
# dropped, every soft bit delivered and compared, weight time and latency.
# About 6.6 million cycles.
test-top_mid_throughput_320:
	@$(call TOP_CASE,top_mid_throughput_320,midamble.throughput_320,125,+TARGETS)

# 4x4 4096-QAM over 200 symbols with M = 32 on a static channel
test-top_mid_accuracy_320:
	@$(call TOP_CASE,top_mid_accuracy_320,midamble.accuracy_320,124,)

# The same at 100 Hz Doppler, then the same channel with M = 0. The log ends
# with the EVM of each block of 32 symbols of both runs. Every check of both
# runs counts.
test-top_mid_doppler_320:
	@$(call RECORD,top_mid_doppler_320, \
	$(call MID_RUN,$(BUILD)/top_mid_doppler_320/mid,midamble.doppler_320,124, \
	  $(call TOP_START,top_mid_doppler_320,124)) && \
	$(call MID_RUN,$(BUILD)/top_mid_doppler_320/nomid,midamble.doppler_nomid_320,124, \
	  $(call TOP_START,top_mid_doppler_320,124)) && \
	$(PYTHON) -m dv.top.block_evm $(BUILD)/top_mid_doppler_320/mid \
	  $(BUILD)/top_mid_doppler_320/nomid)

# Headers one symbol past the length limit, rejected and counted
test-top_mid_range_80:
	@$(call TOP_CASE,top_mid_range_80,midamble.range_80,126,)

# PPDUs at the length limit at +-20 ppm on channels at the delay-spread limit,
# about 1.3 to 1.5 million cycles each
test-top_mid_limit_fast_80:
	@$(call TOP_CASE,top_mid_limit_fast_80,midamble.limit_fast_80,127,)

test-top_mid_limit_slow_80:
	@$(call TOP_CASE,top_mid_limit_slow_80,midamble.limit_slow_80,128,)

test-top_mid_limit_cp8_80:
	@$(call TOP_CASE,top_mid_limit_cp8_80,midamble.limit_cp8_80,129,)

test-top_mid_limit_cp4_80:
	@$(call TOP_CASE,top_mid_limit_cp4_80,midamble.limit_cp4_80,130,)

test-top_mid_streams_80:
	@$(call TOP_CASE,top_mid_streams_80,midamble.streams_80,131,)

test-top_mid_streams_320:
	@$(call TOP_CASE,top_mid_streams_320,midamble.streams_320,132,)

test-top_mid_edges_80:
	@$(call TOP_CASE,top_mid_edges_80,midamble.edges_80,133,)

# PPDU A lost inside its first midamble, PPDU B's STF 896 samples later
test-top_mid_abort_80:
	@$(call TOP_CASE,top_mid_abort_80,midamble.abort_80,134,)

# Decoder held for 30 us from data symbol 15, across the midamble
test-top_mid_stall_80:
	@$(call TOP_CASE,top_mid_stall_80,midamble.stall_80,135,+TARGETS \
	+TARGETS_TIMING_REPORT)

# Each STF arrives while the previous PPDU's midamble and last symbol are in flight
test-top_mid_overlap_80:
	@$(call TOP_CASE,top_mid_overlap_80,midamble.overlap_80,136,)

# Midambles at +1.25 and -1.26 MHz of CFO, where the STF angle wraps
test-top_mid_cfo_wrap_80:
	@$(call TOP_CASE,top_mid_cfo_wrap_80,midamble.cfo_wrap_80,137,)

TOP_TESTS += top_bpsk_80 top_mixed_80 top_mixed_160 top_mixed_320 top_backpressure top_reset \
	top_bad_crc top_registers top_mimo_4x4 top_mimo_2x2 top_hdr_timeout top_truncated \
	top_rpt_overflow top_commit top_cfo_wrap top_three_ppdu top_stall_80

TOP_SIM_F := dv/top/files.f

# Short tests that run the design in four states from unknown values, so that
# an unknown value reaching an output or a check fails. Every other top-level
# test starts the design in two states from a random state drawn from its
# seed, which simulates about three times as fast (verification page).
TOP_FOUR_STATE := top_registers top_reset top_bpsk_80 top_mixed_160 top_mixed_320 \
	top_mimo_4x4 top_bad_crc top_hdr_timeout top_commit top_abort_ltf2_320 top_mid_abort_80 top_track_hold_80

# $(call TOP_START,test,seed): start state of the design
TOP_START = $(if $(filter $(1),$(TOP_FOUR_STATE)),,$(call SIM_RANDOM_STATE,$(2),$(TOP)))

# $(call TOP_CASE,test,case,seed,plusargs): model stimulus, then the testbench
# The stimulus is kept while its key (model sources and case) is unchanged.
TOP_CASE = $(call RECORD,$(1),$(PYTHON) -m dv.model.stimulus --case $(2) --out $(BUILD)/$(1) --cache && \
	$(call SIM_RUN,$(TOP_SIM_F),tb_ane_ofdmrx,$(3),+CASE_DIR=$(BUILD)/$(1) +RUN_DIR=$(BUILD)/$(1) \
	$(call TOP_START,$(1),$(3)) $(4)))

test-top_bpsk_80:
	@$(call TOP_CASE,top_bpsk_80,one_stream.bpsk_80,1,)

test-top_mixed_80:
	@$(call TOP_CASE,top_mixed_80,one_stream.mixed_80,1,)

test-top_mixed_160:
	@$(call TOP_CASE,top_mixed_160,one_stream.mixed_160,1,)

test-top_mixed_320:
	@$(call TOP_CASE,top_mixed_320,one_stream.mixed_320,1,)

# Slow decoder: LLR ready 60 % with 3000-cycle stalls, header port ready 40 %
# and answers after 1000 cycles, report reader ready 20 %
test-top_backpressure:
	@$(call TOP_CASE,top_backpressure,one_stream.qam64_cp16_80,2,+LLR_READY_PCT=60 \
	+LLR_STALL_PER_MILLE=2 +LLR_STALL_CYCLES=3000 +HDR_READY_PCT=40 +HDR_LATENCY=1000 \
	+RPT_READY_PCT=20)

# Reset during the DATA symbols of the first PPDU, then the whole case again
test-top_reset:
	@$(call TOP_CASE,top_reset,one_stream.bpsk_80,3,+RESET_AT=6000)

test-top_bad_crc:
	@$(call TOP_CASE,top_bad_crc,corner.bad_crc,4,)

test-top_registers:
	@$(call RECORD,top_registers,$(call SIM_RUN,$(TOP_SIM_F),tb_ane_ofdmrx,5,+TEST=registers \
	+RUN_DIR=$(BUILD)/top_registers))

test-top_mimo_4x4:
	@$(call TOP_CASE,top_mimo_4x4,mimo.qam4096_80_short,6,)

test-top_mimo_2x2:
	@$(call TOP_CASE,top_mimo_2x2,mimo.qam16_2x2_80,7,)

# PPDU 0 answered after the timeout, inside PPDU 1's request, PPDU 2 never answered
test-top_hdr_timeout:
	@$(call TOP_CASE,top_hdr_timeout,flow.hdr_timeout,8,)

test-top_truncated:
	@$(call TOP_CASE,top_truncated,corner.truncated,9,)

# Report reader held until the last PPDU has ended
test-top_rpt_overflow:
	@$(call TOP_CASE,top_rpt_overflow,flow.rpt_overflow,10,)

# 80 MHz, then 160 MHz, committed in the middle of the 80 MHz PPDU
test-top_commit:
	@$(call TOP_CASE,top_commit,flow.commit_80_160,11,)

test-top_cfo_wrap:
	@$(call TOP_CASE,top_cfo_wrap,corner.cfo_sweep,12,)

# Decoder stalled for 150 us from the end of PPDU 0
test-top_three_ppdu:
	@$(call TOP_CASE,top_three_ppdu,flow.three_ppdu_80,13,)

# Decoder stalled for 48 us from 16 us before the end of PPDU A
test-top_stall_80:
	@$(call TOP_CASE,top_stall_80,flow.stall_80,14,)

# Requirement targets: weight timing and latency per bandwidth and CP
TOP_TESTS += top_targets_80 top_targets_160 top_targets_320 top_targets_4x4 top_throughput_short

test-top_targets_80:
	@$(call TOP_CASE,top_targets_80,targets.timing_80,21,+TARGETS)

test-top_targets_160:
	@$(call TOP_CASE,top_targets_160,targets.timing_160,22,+TARGETS)

test-top_targets_320:
	@$(call TOP_CASE,top_targets_320,targets.timing_320,23,+TARGETS)

test-top_targets_4x4:
	@$(call TOP_CASE,top_targets_4x4,targets.timing_4x4_160,24,+TARGETS)

# Sustained throughput, reduced to five PPDUs of 60 symbols: no sample dropped
# and every soft bit delivered. The timing figures are reported, not checked.
test-top_throughput_short:
	@$(call TOP_CASE,top_throughput_short,targets.throughput_short,25,+TARGETS \
	+TARGETS_TIMING_REPORT)

# Design review cases
TOP_TESTS += top_ppm_fast_80 top_ppm_slow_80 top_ppm_fast_320 top_ppm_slow_320 \
	top_smooth_on_80 top_smooth_off_80 top_spread_limit_80 top_one_symbol_320 \
	top_snr_fast_320 top_snr_slow_320 top_long_fast_80 top_long_slow_80 top_stall_recovery_80

# 4x4 4096-QAM at 40 dB with the receive clock 20 ppm fast and slow
test-top_ppm_fast_80:
	@$(call TOP_CASE,top_ppm_fast_80,review.qam4096_80_fast,61,)

test-top_ppm_slow_80:
	@$(call TOP_CASE,top_ppm_slow_80,review.qam4096_80_slow,62,)

test-top_ppm_fast_320:
	@$(call TOP_CASE,top_ppm_fast_320,review.qam4096_320_fast,63,)

test-top_ppm_slow_320:
	@$(call TOP_CASE,top_ppm_slow_320,review.qam4096_320_slow,64,)

# One 16-tap channel, smoothed and with CTRL.SMOOTH_OFF
test-top_smooth_on_80:
	@$(call TOP_CASE,top_smooth_on_80,review.smooth_on_80,65,)

test-top_smooth_off_80:
	@$(call TOP_CASE,top_smooth_off_80,review.smooth_off_80,65,)

test-top_spread_limit_80:
	@$(call TOP_CASE,top_spread_limit_80,review.spread_limit_80,66,+TAP_DETAIL)

test-top_one_symbol_320:
	@$(call TOP_CASE,top_one_symbol_320,review.one_symbol_320,67,+TAP_DETAIL)

test-top_snr_fast_320:
	@$(call TOP_CASE,top_snr_fast_320,review.snr_320_fast,68,)

test-top_snr_slow_320:
	@$(call TOP_CASE,top_snr_slow_320,review.snr_320_slow,69,)

# 64 symbols at the delay-spread limit, 20 ppm fast and slow. The review cases
# on multipath print the EVM of every data symbol by half band.
test-top_long_fast_80:
	@$(call TOP_CASE,top_long_fast_80,review.long_80_fast,70,+TAP_DETAIL)

test-top_long_slow_80:
	@$(call TOP_CASE,top_long_slow_80,review.long_80_slow,71,+TAP_DETAIL)

# Decoder stalled for 45 us over the end of the PPDU, recovery printed
test-top_stall_recovery_80:
	@$(call TOP_CASE,top_stall_recovery_80,review.stall_recovery_80,72,)

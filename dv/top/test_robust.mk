# Lone STFs, a PPDU cut before its last symbol, arming at the end of an STF,
# exact header timeouts and one-cycle resets
TOP_TESTS += top_lone_stf_160 top_cut_last_80 top_cut_single_80 top_late_arm_80 top_hdr_exact_80 \
	top_reset_pulse_stf_80 top_reset_pulse_hdr_80 top_reset_pulse_data_80
TOP_FOUR_STATE += top_reset_pulse_stf_80 top_reset_pulse_hdr_80 top_reset_pulse_data_80

# 24 lone STFs at 160 MHz, each 2N to 3N samples ahead of a PPDU: every STF a
# false alarm, no header request for it, and every PPDU received
test-top_lone_stf_160:
	@$(call TOP_CASE,top_lone_stf_160,robust.lone_stf_160,131,)

# Three PPDUs whose transmitter stops at the first sample of data symbol 2
test-top_cut_last_80:
	@$(call TOP_CASE,top_cut_last_80,robust.cut_last_80,132,)

# Three PPDUs of one data symbol whose transmitter stops at its first sample
test-top_cut_single_80:
	@$(call TOP_CASE,top_cut_single_80,robust.cut_single_80,136,)

# ENABLE cleared at STF sample 79 and set at STF samples 400 to 600: each PPDU
# received or missed
test-top_late_arm_80:
	@$(call TOP_CASE,top_late_arm_80,robust.late_arm_80,133,)

# HDR_TIMEOUT 0, 1, 2 and 20, answers in and one cycle past the expiry cycle,
# and the rearm after no answer
test-top_hdr_exact_80:
	@$(call TOP_CASE,top_hdr_exact_80,robust.hdr_exact_80,134,)

# One-cycle resets with PPDU 0's PPDU_DONE pending and enabled, in PPDU 1's
# STF, in its header and in its DATA symbols, then the whole case again
test-top_reset_pulse_stf_80:
	@$(call TOP_CASE,top_reset_pulse_stf_80,robust.reset_80,135,+RESET_AT=7700 +RESET_CYCLES=1 \
	+RESET_IRQ_PENDING)

test-top_reset_pulse_hdr_80:
	@$(call TOP_CASE,top_reset_pulse_hdr_80,robust.reset_80,136,+RESET_AT=10200 \
	+RESET_CYCLES=1 +RESET_IRQ_PENDING)

test-top_reset_pulse_data_80:
	@$(call TOP_CASE,top_reset_pulse_data_80,robust.reset_80,137,+RESET_AT=13200 \
	+RESET_CYCLES=1 +RESET_IRQ_PENDING)

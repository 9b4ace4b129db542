# Dense channels: one BPSK symbol through equal Rayleigh taps at every delay up
# to the delay-spread limit of CP 1/4 (and 1/8 at 320 MHz), a new channel for
# every PPDU, N samples of noise apart. The design's T0 may sit on another
# path than the model's there, so the SNR report is printed, not checked.
TOP_TESTS += top_dense_80 top_dense_320 top_dense_lone_80

# 114 taps at 80 MHz, PPDUs at 10, 20 and 30 dB: every PPDU received
test-top_dense_80:
	@$(call TOP_CASE,top_dense_80,dense_channel.cp4_80,191,+SNR_PRINTED_ONLY)

# 454 taps at CP 1/4 and 201 at CP 1/8, 320 MHz, 20 and 30 dB
test-top_dense_320:
	@$(call TOP_CASE,top_dense_320,dense_channel.cp4_cp8_320,192,+SNR_PRINTED_ONLY)

# Lone STFs drawn as in test-top_lone_stf_160, at 80 MHz, each ahead of a PPDU on
# 114 taps: every STF a false alarm and every PPDU received
test-top_dense_lone_80:
	@$(call TOP_CASE,top_dense_lone_80,dense_channel.lone_cp4_80,193,+SNR_PRINTED_ONLY)

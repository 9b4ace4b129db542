# Long channels: one 16-QAM stream of four data symbols per PPDU, CP 1/4 or
# 1/8, preamble at -22 dBFS, no CFO, a new channel for every PPDU and N
# samples of noise apart. The report's T0 and CFO are held to the model's
# within the channel's length (t0_spread), the tolerance of the dense tests,
# because on these channels the design's T0 can sit on another path than
# the model's.
TOP_TESTS += top_long_three_80 top_long_three_320 top_long_equal_80 top_long_equal_320 \
	top_long_cp8_80 top_long_cp8_320

# Paths of 0.3, 1 and 0.3 of the power at 0, 40 and 112 samples (0, 160 and
# 448 at 320 MHz), 35 dB: the tap EVM within 1 dB of the ideal-timing model
test-top_long_three_80:
	@$(call TOP_CASE,top_long_three_80,long_channel.three_path_80,201,)

test-top_long_three_320:
	@$(call TOP_CASE,top_long_three_320,long_channel.three_path_320,202,)

# Equal taps up to the CP 1/4 limit (114 and 454), 35 dB, bounded the same way
test-top_long_equal_80:
	@$(call TOP_CASE,top_long_equal_80,long_channel.equal_80,203,)

test-top_long_equal_320:
	@$(call TOP_CASE,top_long_equal_320,long_channel.equal_320,204,)

# Equal taps up to the CP 1/8 limit (51 and 201), 10 dB: every PPDU received
# and the report's T0 within the window budget of the true first path. A
# path tau samples after T0 is clean while -N/64 <= tau <= CP - N/64 holds
# with the worst drift of CP 1/8 (6 and 24 samples) taken off both ends, so
# T0 may lie 0 to 2 samples after the first path at 80 MHz and 0 to 8 at
# 320 MHz.
test-top_long_cp8_80:
	@$(call TOP_CASE,top_long_cp8_80,long_channel.cp8_80,205,)

test-top_long_cp8_320:
	@$(call TOP_CASE,top_long_cp8_320,long_channel.cp8_320,206,)

# Two-lane training path: one 24-symbol PPDU of 4x4 4096-QAM at 2048 points
# and CP 1/16, with the decoder always ready and with one stall inside the
# data symbols. Every soft bit is compared with the model, and each symbol and
# stream may have at most 0.5 % of its sure soft bits of the wrong sign.
TOP_TESTS += top_two_lane_ready_320 top_two_lane_stall_2us_320 top_two_lane_stall_5us_320 \
	top_two_lane_stall_10us_320 top_two_lane_overflow_320

TWO_LANE_ARGS := +TARGETS +SYMBOL_SURE_PER_MILLE=5

# No overflow, weight time, latency and every beat of every data symbol
test-top_two_lane_ready_320:
	@$(call TOP_CASE,top_two_lane_ready_320,two_lane.ready_320,101,$(TWO_LANE_ARGS))

# Stalls of 2 and 4.7 us from the data tones of symbol 1 must not overflow.
# The stall shows in the latency, which is printed and not checked.
test-top_two_lane_stall_2us_320:
	@$(call TOP_CASE,top_two_lane_stall_2us_320,two_lane.stall_2us_320,102,$(TWO_LANE_ARGS) \
	+TARGETS_LATENCY_REPORT)

test-top_two_lane_stall_5us_320:
	@$(call TOP_CASE,top_two_lane_stall_5us_320,two_lane.stall_5us_320,103,$(TWO_LANE_ARGS) \
	+TARGETS_LATENCY_REPORT)

# 10 us from symbol 12: received, or aborted by an overflow with an abort beat
test-top_two_lane_stall_10us_320:
	@$(call TOP_CASE,top_two_lane_stall_10us_320,two_lane.stall_10us_320,104,$(TWO_LANE_ARGS) \
	+TARGETS_LATENCY_REPORT)

# 30 us from symbol 12: overflow, reported as such, and one abort beat
test-top_two_lane_overflow_320:
	@$(call TOP_CASE,top_two_lane_overflow_320,two_lane.overflow_320,105,$(TWO_LANE_ARGS))

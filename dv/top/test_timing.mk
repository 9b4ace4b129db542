# Fine-timing cases: an early weak path, drift over the longest PPDU, 2048-point
# accuracy at +-20 ppm, and a PPDU whose correlator sidelobe passed for the first path
TOP_TESTS += top_two_path_320 top_drift_fast_320 top_drift_slow_320 top_accuracy_fast_320 \
	top_accuracy_slow_320 top_sidelobe_320

# First path at a third of the power, 60 samples ahead of the stronger one
test-top_two_path_320:
	@$(call TOP_CASE,top_two_path_320,timing.two_path_320,81,+TAP_DETAIL)

# 512 data symbols on a uniform channel at the delay-spread limit, 20 ppm fast and slow
test-top_drift_fast_320:
	@$(call TOP_CASE,top_drift_fast_320,timing.drift_320_fast,82,)

test-top_drift_slow_320:
	@$(call TOP_CASE,top_drift_slow_320,timing.drift_320_slow,83,)

test-top_accuracy_fast_320:
	@$(call TOP_CASE,top_accuracy_fast_320,timing.qam4096_320_fast,84,)

test-top_accuracy_slow_320:
	@$(call TOP_CASE,top_accuracy_slow_320,timing.qam4096_320_slow,85,)

test-top_sidelobe_320:
	@$(call TOP_CASE,top_sidelobe_320,timing.snr_320_slow_302,86,)

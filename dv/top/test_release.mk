# Release 1.0.1 tests
TOP_TESTS += top_abort_ltf2_320

# PPDU A cut short in its HDR, aborted for the signal loss while the
# estimator's noise pass runs, then PPDU B right behind it, received with the
# model's SNR. Without the cut, A's header-pass flag rises 4369 cycles after
# its last LTF2 sample (T0 + 4095), and the noise pass takes at most the 1039
# cycles before it, so A's report must arrive 7055 to 7979 samples after its
# T0 (8 samples in 9 cycles), and A must make no header request.
test-top_abort_ltf2_320:
	@$(call TOP_CASE,top_abort_ltf2_320,release.abort_ltf2_320,111,+ABORT_PPDU=0 \
	+ABORT_FROM=7055 +ABORT_TO=7979)

# A commit of the reserved bandwidth while idle and one of no antenna while
# PPDU 0 is in flight, both refused, then PPDU 1 at the old settings
TOP_TESTS += top_commit_refused_80

test-top_commit_refused_80:
	@$(call TOP_CASE,top_commit_refused_80,release.refused_commit_80,112,+REFUSED_COMMITS)

# The pilot tracker's share of the EVM measured on the design, against the
# same data-aided fit of phase and slope per symbol as study-tracker. Kept
# out of make test for its length.
.PHONY: study-top_tracker
study-top_tracker:
	@$(call TOP_CASE,top_tracker_80,release.tracker_80,113,+TAP_DUMP=$(BUILD)/top_tracker_80/tap.txt)
	$(PYTHON) -m dv.top.tracker_share $(BUILD)/top_tracker_80 $(BUILD)/top_tracker_80/tap.txt \
	  > $(BUILD)/top_tracker_80/tracker.txt && cat $(BUILD)/top_tracker_80/tracker.txt

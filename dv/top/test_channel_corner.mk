# Channel corners at 80 MHz: a null on a pilot, correlated columns with
# cancelling MLTF and MID symbols, and the channel update at the smallest MU
TOP_TESTS += top_null_pilot_80 top_null_pilot_hdr_80 top_null_pilot_mimo_80 top_correlated_2ss_80 \
	top_correlated_mid_2ss_80 top_correlated_mid_4ss_80 top_track_mu0_80 top_track_mu1_80

# One 16-QAM stream, every antenna's null on pilot 107: received, header right
test-top_null_pilot_80:
	@$(call TOP_CASE,top_null_pilot_80,corner_channel.null_pilot_80,171,)

# The same on a draw whose header estimate of tone 107 rounds to zero on
# every antenna: received, header right
test-top_null_pilot_hdr_80:
	@$(call TOP_CASE,top_null_pilot_hdr_80,corner_channel.null_pilot_hdr_80,178,)

# Two 16-QAM streams, nulls on pilot -17, a midamble and the update on
test-top_null_pilot_mimo_80:
	@$(call TOP_CASE,top_null_pilot_mimo_80,corner_channel.null_pilot_mimo_80,172,)

# Two QPSK streams on correlated columns at LOSS_SHIFT 3: received, not lost
test-top_correlated_2ss_80:
	@$(call TOP_CASE,top_correlated_2ss_80,corner_channel.correlated_2ss_80,173,)

# The same with a midamble, two and four streams
test-top_correlated_mid_2ss_80:
	@$(call TOP_CASE,top_correlated_mid_2ss_80,corner_channel.correlated_mid_2ss_80,174,)

test-top_correlated_mid_4ss_80:
	@$(call TOP_CASE,top_correlated_mid_4ss_80,corner_channel.correlated_mid_4ss_80,175,)

# TRACK written 0x01 and 0x11, read back with MU 2, then four streams of
# 4096-QAM with no sure soft bit of the wrong sign, run again with the update
# off on the same samples. The design's tap EVM at MU 2 may lose at most
# 0.5 dB more against the update off than the model's, and the model's bound
# of each run alone is printed, not checked.
MU0_DIR = $(BUILD)/top_track_mu0_80
test-top_track_mu0_80:
	@$(call RECORD,top_track_mu0_80, \
	$(call TRACK_RUN,$(MU0_DIR)/on,corner_channel.track_mu0_80,176, \
	  $(call TOP_START,top_track_mu0_80,176) +TAP_EVM_PRINTED_ONLY) && \
	$(call TRACK_RUN,$(MU0_DIR)/off,corner_channel.track_mu0_off_80,176, \
	  $(call TOP_START,top_track_mu0_80,176) +TAP_EVM_PRINTED_ONLY) && \
	$(PYTHON) -m dv.top.track_compare near_off $(MU0_DIR)/on $(MU0_DIR)/off)

MU1_DIR = $(BUILD)/top_track_mu1_80
test-top_track_mu1_80:
	@$(call RECORD,top_track_mu1_80, \
	$(call TRACK_RUN,$(MU1_DIR)/on,corner_channel.track_mu1_80,177, \
	  $(call TOP_START,top_track_mu1_80,177) +TAP_EVM_PRINTED_ONLY) && \
	$(call TRACK_RUN,$(MU1_DIR)/off,corner_channel.track_mu1_off_80,177, \
	  $(call TOP_START,top_track_mu1_80,177) +TAP_EVM_PRINTED_ONLY) && \
	$(PYTHON) -m dv.top.track_compare near_off $(MU1_DIR)/on $(MU1_DIR)/off)

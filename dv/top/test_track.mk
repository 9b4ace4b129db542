# Decision-directed update at the top level: accuracy and benefit, static
# channel, timing targets, streams, TRACK written between and inside PPDUs,
# an abort with refreshes in flight, a training read held by the refresh
# loop, stalls, the reader's hold and throughput.
# Every case sets the update per PPDU in track.txt and is compared with the
# model running the same update.
TOP_TESTS += top_track_accuracy_320 top_track_doppler_320 top_track_benefit_320 \
	top_track_static_80 top_track_targets_80 top_track_targets_320 top_track_streams_80 \
	top_track_streams_320 top_track_toggle_80 top_track_abort_80 top_track_train_wait_80 \
	top_track_stall_2us_320 top_track_stall_5us_320 top_track_stall_10us_320 top_track_hold_80 \
	top_track_throughput_320 top_track_stall_mid_10us_1ss_320

# $(call TRACK_RUN,folder,case,seed,plusargs): one run of a target with several
TRACK_RUN = rm -f $(1)/evm.txt && $(PYTHON) -m dv.model.stimulus --case $(2) --out $(1) --cache && \
	$(call SIM_RUN,$(TOP_SIM_F),tb_ane_ofdmrx,$(3),+CASE_DIR=$(1) +RUN_DIR=$(1) $(4))

# 4x4 4096-QAM over 200 symbols with M = 32 and the update on, on a static
# channel and at 100 Hz Doppler: tap EVM within 0.5 dB of the model
test-top_track_accuracy_320:
	@$(call TOP_CASE,top_track_accuracy_320,track.accuracy_320,141,)

test-top_track_doppler_320:
	@$(call TOP_CASE,top_track_doppler_320,track.doppler_320,142,)

# One 100 Hz channel with 64-QAM, three times: M = 32 and the update, the
# update alone, and neither. The EVM of the design over the last 32 data
# symbols must gain 10 dB and 6 dB on the third run. In the second run the
# EVM rises from -13 dB to about -1 dB, so many decisions are wrong, and
# design and model each feed their own decisions back into H. Their channel
# estimates drift apart, and so do their soft-bit signs. That run prints its
# wrong-sign and saturation counts instead of checking them.
BENEFIT_DIR = $(BUILD)/top_track_benefit_320
test-top_track_benefit_320:
	@$(call RECORD,top_track_benefit_320, \
	$(call TRACK_RUN,$(BENEFIT_DIR)/both,track.benefit_both_320,143, \
	  $(call TOP_START,top_track_benefit_320,143)) && \
	$(call TRACK_RUN,$(BENEFIT_DIR)/update,track.benefit_update_320,143, \
	  $(call TOP_START,top_track_benefit_320,143) +SOFT_BITS_PRINTED_ONLY) && \
	$(call TRACK_RUN,$(BENEFIT_DIR)/none,track.benefit_none_320,143, \
	  $(call TOP_START,top_track_benefit_320,143)) && \
	$(PYTHON) -m dv.top.track_compare benefit $(BENEFIT_DIR)/both $(BENEFIT_DIR)/update \
	  $(BENEFIT_DIR)/none)

# The requirements' accuracy case with the update on and off: on may be at
# most 0.2 dB worse, in the model and in the design
STATIC_DIR = $(BUILD)/top_track_static_80
test-top_track_static_80:
	@$(call RECORD,top_track_static_80, \
	$(call TRACK_RUN,$(STATIC_DIR)/on,track.static_on_80,144, \
	  $(call TOP_START,top_track_static_80,144)) && \
	$(call TRACK_RUN,$(STATIC_DIR)/off,track.static_off_80,144, \
	  $(call TOP_START,top_track_static_80,144)) && \
	$(PYTHON) -m dv.top.track_compare static $(STATIC_DIR)/on $(STATIC_DIR)/off)

# One PPDU per CP with one midamble each: weight time of the MIMO and
# midamble passes, latency of every data symbol
test-top_track_targets_80:
	@$(call TOP_CASE,top_track_targets_80,track.timing_80,145,+TARGETS)

test-top_track_targets_320:
	@$(call TOP_CASE,top_track_targets_320,track.timing_320,146,+TARGETS)

test-top_track_streams_80:
	@$(call TOP_CASE,top_track_streams_80,track.streams_80,147,)

test-top_track_streams_320:
	@$(call TOP_CASE,top_track_streams_320,track.streams_320,148,)

# On, off, on with off written inside, off with on written inside. Each
# PPDU's gated tones are read between PPDUs and compared with the model.
test-top_track_toggle_80:
	@$(call TOP_CASE,top_track_toggle_80,track.toggle_80,149,+TRACK_SKIP_PER_PPDU)

# PPDU A lost to a signal loss while the reader catches up after a stall,
# PPDU B's STF N/2 after the first silent block. The abort must cut a DATA
# symbol of A on the tap, and B must be received.
test-top_track_abort_80:
	@$(call TOP_CASE,top_track_abort_80,track.abort_80,150,+TRACK_ABORT_PPDU=0)

# PPDU B at once after A, with the decoder held over A's end until B's LTF1
# has arrived. B's LTF1 is written while A's last data symbol is read, and
# its read must wait for A's tones in the updater and the lanes.
test-top_track_train_wait_80:
	@$(call TOP_CASE,top_track_train_wait_80,track.train_wait_80,157,+TRACK_TRAIN_WAIT_PPDU=1)

# Decoder stalls inside the data symbols at 2048 points and CP 1/16, as in
# the two-lane tests. Each symbol and stream may have at most 0.5 % of its
# sure soft bits of the wrong sign, so an overwritten tone fails. The
# latency and the recovery after the stall are printed.
TRACK_STALL_ARGS := +TARGETS +TARGETS_LATENCY_REPORT +SYMBOL_SURE_PER_MILLE=5

test-top_track_stall_2us_320:
	@$(call TOP_CASE,top_track_stall_2us_320,track.stall_2us_320,151,$(TRACK_STALL_ARGS))

test-top_track_stall_5us_320:
	@$(call TOP_CASE,top_track_stall_5us_320,track.stall_5us_320,152,$(TRACK_STALL_ARGS))

# Received, or aborted by an overflow with one abort beat
test-top_track_stall_10us_320:
	@$(call TOP_CASE,top_track_stall_10us_320,track.stall_10us_320,153,$(TRACK_STALL_ARGS))

# The stalls again from data symbol 10 of 48, with a midamble every 16, so
# that the catch-up reaches the midamble after symbol 15. Every training read
# start is checked against the refresh tones in flight, and the hold of each
# MID read is printed. Midamble weight times are printed, not checked, since
# the midamble pass waits for the reader. The runs with the update off give
# the cost of the refresh wait. Only the one-stream 10 us case with the update
# on is in TOP_TESTS.
TRACK_MID_STALL_ARGS := $(TRACK_STALL_ARGS) +TARGETS_TIMING_REPORT +TRAIN_START_CHECK

test-top_track_stall_mid_2us_320:
	@$(call TOP_CASE,top_track_stall_mid_2us_320,track.stall_mid_2us_320,158,$(TRACK_MID_STALL_ARGS))

test-top_track_stall_mid_5us_320:
	@$(call TOP_CASE,top_track_stall_mid_5us_320,track.stall_mid_5us_320,159,$(TRACK_MID_STALL_ARGS))

test-top_track_stall_mid_10us_320:
	@$(call TOP_CASE,top_track_stall_mid_10us_320,track.stall_mid_10us_320,160, \
	$(TRACK_MID_STALL_ARGS))

test-top_track_stall_mid_5us_off_320:
	@$(call TOP_CASE,top_track_stall_mid_5us_off_320,track.stall_mid_5us_off_320,159, \
	$(TRACK_MID_STALL_ARGS))

test-top_track_stall_mid_10us_off_320:
	@$(call TOP_CASE,top_track_stall_mid_10us_off_320,track.stall_mid_10us_off_320,160, \
	$(TRACK_MID_STALL_ARGS))

# One stream, so one MID symbol a midamble, whose slack no longer hides the
# backlog. The catch-up runs through the midamble, and the first MID read
# must be held by refresh tones in flight.
test-top_track_stall_mid_10us_1ss_320:
	@$(call TOP_CASE,top_track_stall_mid_10us_1ss_320,track.stall_mid_10us_1ss_320,161, \
	$(TRACK_MID_STALL_ARGS) +TRACK_MID_HOLD_SEEN)

test-top_track_stall_mid_10us_1ss_off_320:
	@$(call TOP_CASE,top_track_stall_mid_10us_1ss_off_320,track.stall_mid_10us_1ss_off_320,161, \
	$(TRACK_MID_STALL_ARGS))

# 15 us stall at 512 points: the reader reads back to back afterwards and
# must be held by the refresh compare
test-top_track_hold_80:
	@$(call TOP_CASE,top_track_hold_80,track.hold_80,154,$(TRACK_STALL_ARGS) +TRACK_HOLD_SEEN)

# Four PPDUs of 200 symbols back to back, M = 16 and the update on: no
# sample dropped, every soft bit delivered, weight time and latency
test-top_track_throughput_320:
	@$(call TOP_CASE,top_track_throughput_320,track.throughput_320,155,+TARGETS)

# The requirements' fifty PPDUs with M = 16 and the update on, about 30
# million cycles. Not in TOP_TESTS.
test-top_track_throughput: SIM_CPUS = $(LONG_THREADS)
test-top_track_throughput:
	@$(call TOP_CASE,top_track_throughput,track.throughput,156,+TARGETS +TARGETS_TIMING_REPORT \
	$(call SIM_THREADS,$(LONG_THREADS)))

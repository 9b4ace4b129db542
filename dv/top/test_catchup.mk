# Catch-up of the feeder: sync with LTF1 buffered at 2048 points, then a header
# hold and a decoder stall at each FFT size. No PPDU may overflow.
TOP_TESTS += top_sync_buffered_320 top_hdr_hold_80 top_hdr_hold_160 top_hdr_hold_320 \
	top_catchup_stall_80 top_catchup_stall_160 top_catchup_stall_320

test-top_sync_buffered_320:
	@$(call TOP_CASE,top_sync_buffered_320,catchup.sync_320,101,)

# $(call CATCHUP_CASE,test,case,seed,plusargs,awk check of targets.txt): as
# TOP_CASE with the target monitor reporting, then a check that the case did
# hold the feeder. targets.txt has one line per PPDU received: index, pass,
# MHz, CP, streams, weight time, its limit P, worst latency, its limit 2P + 1 us.
CATCHUP_CASE = $(call RECORD,$(1),$(PYTHON) -m dv.model.stimulus --case $(2) --out $(BUILD)/$(1) \
	--cache && $(call SIM_RUN,$(TOP_SIM_F),tb_ane_ofdmrx,$(3),+CASE_DIR=$(BUILD)/$(1) \
	+RUN_DIR=$(BUILD)/$(1) +TARGETS +TARGETS_TIMING_REPORT $(call TOP_START,$(1),$(3)) $(4)) && \
	awk '$(5)' $(BUILD)/$(1)/targets.txt)

# The header answer arrives this many cycles after the request, inside a
# header timeout programmed just above it, so MLTF4 waits in the buffer past
# its last sample. A block that meets the weight-time target without a hold
# then shows a weight time above one symbol period.
HOLD_80 := +HDR_LATENCY=18500 +HDR_TIMEOUT=18900
HOLD_160 := +HDR_LATENCY=12200 +HDR_TIMEOUT=12600
HOLD_320 := +HDR_LATENCY=9100 +HDR_TIMEOUT=9500
HOLD_SEEN = $$6 <= $$7 { print "PPDU " $$1 ": weight time " $$6 " within " $$7 \
	" cycles. MLTF4 was not held"; bad = 1 } END { exit bad || NR == 0 }

test-top_hdr_hold_80:
	@$(call CATCHUP_CASE,top_hdr_hold_80,catchup.hdr_hold_80,102,$(HOLD_80),$(HOLD_SEEN))

test-top_hdr_hold_160:
	@$(call CATCHUP_CASE,top_hdr_hold_160,catchup.hdr_hold_160,103,$(HOLD_160),$(HOLD_SEEN))

test-top_hdr_hold_320:
	@$(call CATCHUP_CASE,top_hdr_hold_320,catchup.hdr_hold_320,104,$(HOLD_320),$(HOLD_SEEN))

# Decoder stalls of 40, 26 and 11 us from data symbol 2. A symbol whose last
# soft bit leaves more than two symbol periods after its last sample kept its
# bank past the sample N/2 of the symbol two later, whatever the framer held,
# so the feeder waited for its credit.
STALL_SEEN = $$8 <= $$9 - 360 { print "PPDU " $$1 ": worst latency " $$8 " within 2P = " \
	$$9 - 360 " cycles. The feeder was not held"; bad = 1 } END { exit bad || NR == 0 }

test-top_catchup_stall_80:
	@$(call CATCHUP_CASE,top_catchup_stall_80,catchup.stall_80,105,,$(STALL_SEEN))

test-top_catchup_stall_160:
	@$(call CATCHUP_CASE,top_catchup_stall_160,catchup.stall_160,106,,$(STALL_SEEN))

test-top_catchup_stall_320:
	@$(call CATCHUP_CASE,top_catchup_stall_320,catchup.stall_320,107,,$(STALL_SEEN))

# Closure tests: three streams, MIMO at 320 MHz, weak channels, overlapping
# PPDUs, overflow, carrier changes and the full throughput run
TOP_TESTS += top_streams_3_80 top_streams_2_320 top_dead_antenna_80 top_dead_antenna_low_80 \
	top_rank_deficient_80 top_rank_deficient_high_80 top_overlap_80 top_overflow_80 \
	top_commit_320_80 top_commit_80_320 top_throughput

test-top_streams_3_80:
	@$(call TOP_CASE,top_streams_3_80,closure.streams_3_80,81,)

test-top_streams_2_320:
	@$(call TOP_CASE,top_streams_2_320,closure.streams_2_320,82,)

# Antenna 1 dead and a rank-2 channel, at -15 dBFS and at the input range's
# ends (-30 dBFS for the dead antenna, -6 dBFS for rank 2)
test-top_dead_antenna_80:
	@$(call TOP_CASE,top_dead_antenna_80,closure.dead_antenna_80,83,)

test-top_dead_antenna_low_80:
	@$(call TOP_CASE,top_dead_antenna_low_80,closure.dead_antenna_low_80,83,)

test-top_rank_deficient_80:
	@$(call TOP_CASE,top_rank_deficient_80,closure.rank_deficient_80,84,)

test-top_rank_deficient_high_80:
	@$(call TOP_CASE,top_rank_deficient_high_80,closure.rank_deficient_high_80,84,)

# Three PPDUs with no gap; each STF must enter before the previous TLAST
test-top_overlap_80:
	@$(call TOP_CASE,top_overlap_80,closure.overlap_80,85,)

# Decoder held for 150 us inside a 60-symbol PPDU: overflow, abort beat,
# counter and interrupt, then the next PPDU received
test-top_overflow_80:
	@$(call TOP_CASE,top_overflow_80,closure.overflow_80,86,)

# Carrier commits written in the middle of the first carrier's PPDU
test-top_commit_320_80:
	@$(call TOP_CASE,top_commit_320_80,closure.commit_320_80,87,)

test-top_commit_80_320:
	@$(call TOP_CASE,top_commit_80_320,closure.commit_80_320,88,)

# Sustained throughput, the requirement's run: 50 copies of one PPDU of 200
# symbols, 4x4 4096-QAM at 320 MHz with 16 us gaps. About 26 million cycles.
test-top_throughput: SIM_CPUS = $(LONG_THREADS)
test-top_throughput:
	@$(call TOP_CASE,top_throughput,targets.throughput,26,+TARGETS +TARGETS_TIMING_REPORT \
	$(call SIM_THREADS,$(LONG_THREADS)))

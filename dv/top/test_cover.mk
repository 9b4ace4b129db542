# Cover tests: headers out of range, 160 and 320 MHz stream counts, and a
# weight bank written while the other bank still delivers
TOP_TESTS += top_header_range_80 top_header_streams_80 top_streams_2_3_160 top_streams_3_320 \
	top_bank_overlap_80

# Headers with a reserved modulation and n_sym of 600 and 0, then four
# streams with three antennas active
test-top_header_range_80:
	@$(call TOP_CASE,top_header_range_80,cover.header_range_80,91,)

test-top_header_streams_80:
	@$(call TOP_CASE,top_header_streams_80,cover.header_streams_80,92,)

test-top_streams_2_3_160:
	@$(call TOP_CASE,top_streams_2_3_160,cover.streams_2_3_160,93,)

test-top_streams_3_320:
	@$(call TOP_CASE,top_streams_3_320,cover.streams_3_320,94,)

# Decoder ready 5 % of cycles, so PPDU 2 is trained into bank 0 while PPDU 1
# still delivers from bank 1
test-top_bank_overlap_80:
	@$(call TOP_CASE,top_bank_overlap_80,cover.bank_overlap_80,95,+LLR_READY_PCT=5)

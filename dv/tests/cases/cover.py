"""Cover cases: headers out of range, 160 and 320 MHz stream counts, weight bank overlap."""

SHORT_2 = {"n_ss": 2, "modulation": "qam16", "cp": "1/16", "n_sym": 2}

CASES = {
    # Each header passes its CRC but carries a reserved modulation, too many
    # symbols or none. The waveform behind it is a valid 2-stream PPDU.
    "header_range_80": {"bw": 80, "snr_db": 35.0, "taps": 8, "seed": 91,
                        "ppdus": [SHORT_2,
                                  dict(SHORT_2, hdr_fields={"modulation": 7}),
                                  dict(SHORT_2, hdr_fields={"n_sym": 600}),
                                  dict(SHORT_2, hdr_fields={"n_sym": 0}),
                                  dict(SHORT_2, modulation="qam64")]},

    # Antennas 0 to 2 active; a header with four streams is out of range
    "header_streams_80": {"bw": 80, "snr_db": 35.0, "taps": 8, "ant_mask": 0x7, "seed": 92,
                          "ppdus": [SHORT_2,
                                    dict(SHORT_2, hdr_fields={"n_ss": 4}),
                                    {"n_ss": 3, "modulation": "qam64", "cp": "1/8", "n_sym": 2}]},

    "streams_2_3_160": {"bw": 160, "snr_db": 35.0, "taps": 8, "seed": 93,
                        "ppdus": [{"n_ss": 2, "modulation": "qam256", "cp": "1/8", "n_sym": 2},
                                  {"n_ss": 3, "modulation": "qam64", "cp": "1/16", "n_sym": 2}]},
    "streams_3_320": {"bw": 320, "snr_db": 35.0, "taps": 8, "seed": 94,
                      "ppdus": [{"n_ss": 3, "modulation": "qam256", "cp": "1/16", "n_sym": 2}]},

    # Three PPDUs with no gap, run with a slow decoder, so that PPDU 1 (bank 1)
    # still delivers when PPDU 2 (bank 0) sends its header request
    "bank_overlap_80": {"bw": 80, "snr_db": 40.0, "taps": 8, "gap_us": 0.0, "overlap": 1,
                        "seed": 95,
                        "ppdus": [SHORT_2,
                                  {"n_ss": 4, "modulation": "qam256", "cp": "1/16", "n_sym": 3},
                                  dict(SHORT_2, cp="1/4")]},
}

"""Gate-level cases: short PPDUs through the whole receive path, one with the update on."""

CASES = {
    "bpsk_1sym_80": {"bw": 80, "snr_db": 30.0, "taps": 3, "lead_us": 2.0, "gap_us": 2.0,
                     "ppdus": [{"modulation": "bpsk", "cp": "1/16", "n_sym": 1}]},

    # Three data symbols with the update on, so symbols 1 and 2 are detected
    # with refreshed weights. With 64-QAM at 15 dB over 8 taps the gate
    # skips some tones of the updated symbols, so its skip path runs too.
    # A midamble would need 17 data symbols (M is at least 16).
    "track_80": {"bw": 80, "snr_db": 15.0, "taps": 8, "lead_us": 2.0, "gap_us": 2.0,
                 "ppdus": [{"n_ss": 4, "modulation": "qam64", "cp": "1/16", "n_sym": 3,
                            "track": {"enable": 1, "mu": 3}}]},
}

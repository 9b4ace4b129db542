"""Gate-level case: the shortest PPDU that still runs the whole receive path."""

CASES = {
    "bpsk_1sym_80": {"bw": 80, "snr_db": 30.0, "taps": 3, "lead_us": 2.0, "gap_us": 2.0,
                     "ppdus": [{"modulation": "bpsk", "cp": "1/16", "n_sym": 1}]},
}

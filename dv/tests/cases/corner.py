"""Corner cases: CFO wrap, dead antenna, rank deficiency, truncation, bad header."""

SHORT = {"n_ss": 1, "modulation": "qpsk", "cp": "1/4", "n_sym": 3}
WRAP_HZ = [1.24e6, -1.24e6, 1.25e6, -1.25e6, 1.26e6, -1.26e6]

CASES = {
    "cfo_wrap_pos": {"bw": 80, "snr_db": 30.0, "cfo_hz": 1.25e6, "ppdus": [SHORT] * 2, "seed": 21},
    "cfo_wrap_neg": {"bw": 80, "snr_db": 30.0, "cfo_hz": -1.26e6, "ppdus": [SHORT] * 2, "seed": 22},
    "dead_antenna": {"bw": 80, "snr_db": 35.0, "taps": 8, "dead": (3,), "seed": 23,
                     "ppdus": [{"n_ss": 3, "modulation": "qam16", "cp": "1/8", "n_sym": 3}]},
    "rank_deficient": {"bw": 80, "snr_db": 35.0, "taps": 8, "rank": 1, "seed": 24,
                       "ppdus": [{"n_ss": 2, "modulation": "qpsk", "cp": "1/4", "n_sym": 3}]},
    "truncated": {"bw": 80, "snr_db": 30.0, "seed": 25,
                  "ppdus": [dict(SHORT, n_sym=6, keep_symbols=2), SHORT]},
    "bad_crc": {"bw": 80, "snr_db": 30.0, "seed": 26,
                "ppdus": [dict(SHORT, bad_crc=True), SHORT]},
    "spread_limit_80": {"bw": 80, "snr_db": 35.0, "taps": 18, "profile": "uniform",
                        "offset_ppm": -20.0, "seed": 27,
                        "ppdus": [{"n_ss": 2, "modulation": "qam64", "cp": "1/16", "n_sym": 4}]},
    "cfo_sweep": {"bw": 80, "snr_db": 30.0, "cfo_hz": WRAP_HZ, "gap_us": 4.0, "seed": 29,
                  "ppdus": [dict(SHORT, n_sym=1)] * len(WRAP_HZ)},
    "no_gap": {"bw": 160, "snr_db": 35.0, "gap_us": 0.0, "seed": 28, "ppdus": [SHORT] * 3},
}

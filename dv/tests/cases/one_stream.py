"""One-stream cases: every bandwidth, BPSK to 64-QAM, short PPDUs back to back."""

MIXED = [
    {"modulation": "bpsk", "cp": "1/4", "n_sym": 3},
    {"modulation": "qpsk", "cp": "1/16", "n_sym": 2},
    {"modulation": "qam16", "cp": "1/4", "n_sym": 2},
    {"modulation": "qam64", "cp": "1/16", "n_sym": 3},
]

CASES = {
    "bpsk_80": {"bw": 80, "snr_db": 30.0, "taps": 3,
                "ppdus": [{"modulation": "bpsk", "cp": "1/4", "n_sym": 4}] * 2},
    "mixed_80": {"bw": 80, "snr_db": 35.0, "taps": 4, "ppdus": MIXED},
    "mixed_160": {"bw": 160, "snr_db": 35.0, "taps": 4, "ppdus": MIXED, "seed": 2},
    "mixed_320": {"bw": 320, "snr_db": 40.0, "taps": 4, "ppdus": MIXED, "seed": 3},
    "qam64_cp16_80": {"bw": 80, "snr_db": 40.0, "taps": 6, "cfo_hz": 200e3,
                      "ppdus": [{"modulation": "qam64", "cp": "1/16", "n_sym": 6}] * 3,
                      "seed": 4},
}

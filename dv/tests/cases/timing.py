"""Fine-timing cases: an early weak path, drift over the longest PPDU, 2048-point accuracy at +-20 ppm."""

QAM4096 = {"n_ss": 4, "modulation": "qam4096", "cp": "1/16"}

# First path at a third of the power, 60 samples ahead of the stronger one.
# Both paths keep their power on every antenna pair, only the phases are random.
TWO_PATH = [1.0 / 3.0] + [0.0] * 59 + [1.0]

# 320 MHz, CP 1/16: echoes up to 73 samples, the specification's delay-spread limit
LIMIT_320 = {"taps": 74, "profile": "uniform"}
LONGEST = {"n_ss": 1, "modulation": "bpsk", "cp": "1/16", "n_sym": 512}

CASES = {
    "two_path_320": {"bw": 320, "snr_db": 40.0, "profile": TWO_PATH, "fading": "phase",
                     "ideal_check": True, "t0_truth_check": True, "seed": 81,
                     "ppdus": [dict(QAM4096, n_sym=3)]},
    "drift_320_fast": dict(LIMIT_320, bw=320, snr_db=35.0, offset_ppm=-20.0, ideal_check=True,
                           seed=82, ppdus=[LONGEST]),
    "drift_320_slow": dict(LIMIT_320, bw=320, snr_db=35.0, offset_ppm=20.0, ideal_check=True,
                           seed=83, ppdus=[LONGEST]),
    "qam4096_320_fast": {"bw": 320, "snr_db": 40.0, "taps": 16, "offset_ppm": -20.0,
                         "seed": 84, "ppdus": [dict(QAM4096, n_sym=6)] * 2},
    "qam4096_320_slow": {"bw": 320, "snr_db": 40.0, "taps": 16, "offset_ppm": 20.0,
                         "seed": 85, "ppdus": [dict(QAM4096, n_sym=6)] * 2},

    # The PPDU of review.snr_320_slow drawn with seed 302. A correlator sidelobe
    # 64 samples before the peak reached three quarters of it under the former rule.
    "snr_320_slow_302": {"bw": 320, "snr_db": 30.0, "taps": 8, "offset_ppm": 20.0, "seed": 302,
                         "t0_truth_check": True,
                         "ppdus": [{"n_ss": 4, "modulation": "qam64", "cp": "1/16", "n_sym": 1}]},
}

"""Design review cases: sampling offset, smoothing, delay spread, one-symbol 2048-point PPDUs, stalls."""

QAM4096 = {"n_ss": 4, "modulation": "qam4096", "cp": "1/16", "n_sym": 4}
QAM64_2 = {"n_ss": 2, "modulation": "qam64", "cp": "1/16", "n_sym": 64}

# 80 MHz, CP 1/16: echoes up to 18 samples, the specification's delay-spread limit
LIMIT_80 = {"taps": 19, "profile": "uniform"}

CASES = {
    "qam4096_80_fast": {"bw": 80, "snr_db": 40.0, "taps": 16, "offset_ppm": -20.0,
                        "ppdus": [QAM4096], "seed": 61},
    "qam4096_80_slow": {"bw": 80, "snr_db": 40.0, "taps": 16, "offset_ppm": 20.0,
                        "ppdus": [QAM4096], "seed": 62},
    "qam4096_320_fast": {"bw": 320, "snr_db": 40.0, "taps": 16, "offset_ppm": -20.0,
                         "ppdus": [dict(QAM4096, n_sym=2)], "seed": 63},
    "qam4096_320_slow": {"bw": 320, "snr_db": 40.0, "taps": 16, "offset_ppm": 20.0,
                         "ppdus": [dict(QAM4096, n_sym=2)], "seed": 64},
    "smooth_on_80": {"bw": 80, "snr_db": 40.0, "taps": 16, "ppdus": [dict(QAM4096, n_sym=3)],
                     "seed": 65},
    "smooth_off_80": {"bw": 80, "snr_db": 40.0, "taps": 16, "smooth_off": 1,
                      "ppdus": [dict(QAM4096, n_sym=3)], "seed": 65},
    "spread_limit_80": dict(LIMIT_80, bw=80, snr_db=40.0, ppdus=[dict(QAM4096, n_sym=3)],
                            ideal_check=True, seed=66),
    "one_symbol_320": {"bw": 320, "snr_db": 35.0, "taps": 8, "seed": 67,
                       "ppdus": [{"n_ss": 4, "modulation": "qam64", "cp": "1/16", "n_sym": 1},
                                 {"n_ss": 2, "modulation": "qam16", "cp": "1/8", "n_sym": 1},
                                 {"n_ss": 4, "modulation": "qam256", "cp": "1/16", "n_sym": 1}]},
    "snr_320_fast": {"bw": 320, "snr_db": 30.0, "taps": 8, "offset_ppm": -20.0, "seed": 68,
                     "ppdus": [{"n_ss": 4, "modulation": "qam64", "cp": "1/16", "n_sym": 1}]},
    "snr_320_slow": {"bw": 320, "snr_db": 30.0, "taps": 8, "offset_ppm": 20.0, "seed": 69,
                     "ppdus": [{"n_ss": 4, "modulation": "qam64", "cp": "1/16", "n_sym": 1}]},
    "long_80_fast": dict(LIMIT_80, bw=80, snr_db=35.0, offset_ppm=-20.0, ppdus=[QAM64_2],
                         seed=70),
    "long_80_slow": dict(LIMIT_80, bw=80, snr_db=35.0, offset_ppm=20.0, ppdus=[QAM64_2],
                         seed=71),
    "stall_recovery_80": {"bw": 80, "snr_db": 40.0, "taps": 8, "seed": 72,
                          "llr_hold": {"ppdu": 0, "from_end_us": -40.0, "us": 45.0},
                          "ppdus": [dict(QAM4096, n_sym=12)]},
}

"""MIMO cases: the 4x4 4096-QAM accuracy target and fewer streams."""

QAM4096 = {"n_ss": 4, "modulation": "qam4096", "cp": "1/16", "n_sym": 10}

CASES = {
    "qam4096_80": {"bw": 80, "snr_db": 40.0, "taps": 16, "ppdus": [QAM4096] * 2, "seed": 11},
    "qam4096_80_ppm": {"bw": 80, "snr_db": 40.0, "taps": 16, "offset_ppm": 20.0,
                       "cfo_hz": -300e3, "ppdus": [QAM4096] * 2, "seed": 12},
    "qam4096_320_ppm": {"bw": 320, "snr_db": 40.0, "taps": 16, "offset_ppm": -20.0,
                        "ppdus": [dict(QAM4096, n_sym=4)], "seed": 13},
    "streams_2_3_160": {"bw": 160, "snr_db": 35.0, "taps": 8, "seed": 14,
                        "ppdus": [{"n_ss": 2, "modulation": "qam256", "cp": "1/8", "n_sym": 3},
                                  {"n_ss": 3, "modulation": "qam1024", "cp": "1/4", "n_sym": 2}]},
    "qam4096_80_short": {"bw": 80, "snr_db": 40.0, "taps": 16, "seed": 16,
                         "ppdus": [dict(QAM4096, n_sym=3)]},
    "qam16_2x2_80": {"bw": 80, "snr_db": 35.0, "taps": 16, "seed": 17,
                     "ppdus": [{"n_ss": 2, "modulation": "qam16", "cp": "1/16", "n_sym": 3}] * 2},
    "throughput_320": {"bw": 320, "snr_db": 40.0, "taps": 16, "repeat": 50, "seed": 15,
                       "ppdus": [dict(QAM4096, n_sym=200)]},
}

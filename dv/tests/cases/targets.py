"""Target cases: weight timing, latency per data symbol and sustained throughput."""

SHORT = {"n_ss": 1, "modulation": "qam16", "n_sym": 3}
EACH_CP = [dict(SHORT, cp=cp) for cp in ("1/16", "1/8", "1/4")]
QAM4096 = {"n_ss": 4, "modulation": "qam4096", "cp": "1/16"}

# The throughput runs play one PPDU back to back. With no gap after it, the
# 8 us tail and the next copy's 8 us lead make the 16 us gap.
BACK_TO_BACK = {"bw": 320, "snr_db": 40.0, "taps": 16, "gap_us": 0.0, "lead_us": 8.0}

CASES = {
    "timing_80": {"bw": 80, "snr_db": 35.0, "taps": 4, "seed": 61, "ppdus": EACH_CP},
    "timing_160": {"bw": 160, "snr_db": 35.0, "taps": 4, "seed": 62, "ppdus": EACH_CP},
    "timing_320": {"bw": 320, "snr_db": 35.0, "taps": 4, "seed": 63, "ppdus": EACH_CP},
    "timing_4x4_160": {"bw": 160, "snr_db": 40.0, "taps": 8, "seed": 64,
                       "ppdus": [{"n_ss": 4, "modulation": "qam64", "cp": "1/8", "n_sym": 3}]},
    "throughput_short": dict(BACK_TO_BACK, seed=65, repeat=5,
                             ppdus=[dict(QAM4096, n_sym=60)]),
    "throughput": dict(BACK_TO_BACK, seed=66, repeat=50, ppdus=[dict(QAM4096, n_sym=200)]),
}

"""Flow cases: header timeout, report overflow, carrier commit, decoder stalls."""

BPSK_1 = {"n_ss": 1, "modulation": "bpsk", "cp": "1/4", "n_sym": 1}
QPSK_2 = {"n_ss": 1, "modulation": "qpsk", "cp": "1/4", "n_sym": 2}

CASES = {
    "hdr_timeout": {"bw": 80, "snr_db": 30.0, "seed": 41,
                    "ppdus": [dict(BPSK_1, hdr_answer="late"), BPSK_1,
                              dict(BPSK_1, hdr_answer="none"), BPSK_1]},
    "rpt_overflow": {"bw": 80, "snr_db": 30.0, "gap_us": 4.0, "seed": 42, "rpt_hold": 1,
                     "ppdus": [BPSK_1] * 6},
    "commit_80_160": {"bw": 80, "snr_db": 30.0, "seed": 43, "ppdus": [QPSK_2],
                      "then": {"bw": 160, "lead_us": 24.0, "seed": 44, "ppdus": [QPSK_2]}},
    "three_ppdu_80": {"bw": 80, "snr_db": 30.0, "seed": 45, "gap_us": 8.0,
                      "llr_hold": {"ppdu": 0, "from_end_us": 0.0, "us": 150.0},
                      "ppdus": [dict(BPSK_1, n_ss=2), dict(BPSK_1, may_overflow=True),
                                dict(BPSK_1, may_overflow=True)]},
    "stall_80": {"bw": 80, "snr_db": 35.0, "seed": 46,
                 "llr_hold": {"ppdu": 0, "from_end_us": -16.0, "us": 48.0},
                 "ppdus": [{"n_ss": 1, "modulation": "qam64", "cp": "1/4", "n_sym": 6},
                           dict(QPSK_2, may_overflow=True)]},
}

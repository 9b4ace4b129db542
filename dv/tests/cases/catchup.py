"""Catch-up cases: sync with LTF1 buffered, feed after a header hold and after a decoder stall."""

QAM64_2 = {"n_ss": 2, "modulation": "qam64", "cp": "1/4", "n_sym": 6}
QAM256_2 = {"n_ss": 2, "modulation": "qam256", "cp": "1/4"}

CASES = {
    # LTF1 is complete in the buffer at the sync decision, so LTF1 and LTF2 go
    # in at one pair per cycle while samples arrive on 8 of 9 cycles
    "sync_320": {"bw": 320, "snr_db": 35.0, "taps": 4, "gap_us": 8.0, "seed": 101,
                 "cfo_hz": [150e3, -420e3],
                 "ppdus": [{"n_ss": 2, "modulation": "qam64", "cp": "1/16", "n_sym": 3},
                           {"n_ss": 1, "modulation": "qam16", "cp": "1/4", "n_sym": 2}]},

    # The header answer comes late enough that MLTF4 waits in the buffer. The
    # answer latency is set by the make target. Every PPDU must still be on
    # the air when the answer comes, or its end reads as a signal loss.
    "hdr_hold_80": {"bw": 80, "snr_db": 35.0, "taps": 4, "seed": 102,
                    "ppdus": [QAM64_2, dict(QAM64_2, n_ss=1, n_sym=4)]},
    "hdr_hold_160": {"bw": 160, "snr_db": 35.0, "taps": 4, "seed": 103,
                     "ppdus": [QAM64_2, dict(QAM64_2, n_ss=1, n_sym=4)]},
    "hdr_hold_320": {"bw": 320, "snr_db": 35.0, "taps": 4, "seed": 104,
                     "ppdus": [QAM64_2, dict(QAM64_2, n_ss=1, n_sym=4)]},

    # A decoder stall from data symbol 2, long enough to fill the framer and
    # hold the feeder at a bank credit, short of the ingress buffer's slack
    "stall_80": {"bw": 80, "snr_db": 35.0, "taps": 4, "seed": 105,
                 "llr_hold": {"ppdu": 0, "from_end_us": -96.0, "us": 40.0},
                 "ppdus": [dict(QAM256_2, n_sym=14)]},
    "stall_160": {"bw": 160, "snr_db": 35.0, "taps": 4, "seed": 106,
                  "llr_hold": {"ppdu": 0, "from_end_us": -80.0, "us": 26.0},
                  "ppdus": [dict(QAM256_2, n_sym=12)]},
    "stall_320": {"bw": 320, "snr_db": 35.0, "taps": 4, "seed": 107,
                  "llr_hold": {"ppdu": 0, "from_end_us": -64.0, "us": 11.0},
                  "ppdus": [dict(QAM256_2, n_sym=10)]},
}

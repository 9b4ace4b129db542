"""Closure cases: three streams, 320 MHz MIMO, weak channels, overlap, overflow, carrier changes."""
IRQ_OVERFLOW = 1 << 4

# Weak channels at the nominal input level and at the limits of the
# specification's input range (-30 and -6 dBFS)
DEAD_ANTENNA = {"bw": 80, "snr_db": 40.0, "taps": 16, "dead": (1,), "seed": 83,
                "ppdus": [{"n_ss": 3, "modulation": "qam16", "cp": "1/16", "n_sym": 3},
                          {"n_ss": 4, "modulation": "qpsk", "cp": "1/8", "n_sym": 2}]}
RANK_2 = {"bw": 80, "snr_db": 40.0, "taps": 16, "rank": 2, "seed": 84,
          "ppdus": [{"n_ss": 4, "modulation": "qpsk", "cp": "1/16", "n_sym": 2},
                    {"n_ss": 3, "modulation": "qam16", "cp": "1/8", "n_sym": 2},
                    {"n_ss": 2, "modulation": "qam256", "cp": "1/16", "n_sym": 2}]}

CASES = {
    "streams_3_80": {"bw": 80, "snr_db": 40.0, "taps": 16, "seed": 81,
                     "ppdus": [{"n_ss": 3, "modulation": "qam256", "cp": "1/16", "n_sym": 3},
                               {"n_ss": 3, "modulation": "qam1024", "cp": "1/8", "n_sym": 2}]},
    "streams_2_320": {"bw": 320, "snr_db": 40.0, "taps": 16, "seed": 82,
                      "ppdus": [{"n_ss": 2, "modulation": "qam4096", "cp": "1/16", "n_sym": 2},
                                {"n_ss": 2, "modulation": "qam64", "cp": "1/4", "n_sym": 2}]},

    # Antenna 1 carries noise only. Four streams on the three live antennas
    # leave P with the noise term as its smallest eigenvalue.
    "dead_antenna_80": dict(DEAD_ANTENNA, level_dbfs=-15.0),
    "dead_antenna_low_80": dict(DEAD_ANTENNA, level_dbfs=-30.0),

    # Transmit chains 2 and 3 repeat chains 0 and 1 turned by a quarter turn
    "rank_deficient_80": dict(RANK_2, level_dbfs=-15.0),
    "rank_deficient_high_80": dict(RANK_2, level_dbfs=-6.0),

    # No gap: each STF follows the previous PPDU's last sample at once
    "overlap_80": {"bw": 80, "snr_db": 40.0, "taps": 8, "gap_us": 0.0, "overlap": 1, "seed": 85,
                   "ppdus": [{"n_ss": 4, "modulation": "qam256", "cp": "1/16", "n_sym": 3},
                             {"n_ss": 2, "modulation": "qam16", "cp": "1/4", "n_sym": 2},
                             {"n_ss": 4, "modulation": "qam64", "cp": "1/16", "n_sym": 2}]},

    # Decoder held for 150 us from data symbol 10 of a 60-symbol PPDU, which
    # fills the framer and then the 51 us ingress buffer
    "overflow_80": {"bw": 80, "snr_db": 40.0, "taps": 8, "seed": 86,
                    "irq_enable": IRQ_OVERFLOW, "abort_beats": 1,
                    "llr_hold": {"ppdu": 0, "from_end_us": -340.0, "us": 150.0},
                    "ppdus": [{"n_ss": 2, "modulation": "qam64", "cp": "1/16", "n_sym": 60,
                               "must_overflow": True},
                              {"n_ss": 1, "modulation": "qam16", "cp": "1/4", "n_sym": 3}]},

    # Carrier changes between 2048 and 512 points, committed mid-PPDU
    "commit_320_80": {"bw": 320, "snr_db": 35.0, "taps": 8, "seed": 87,
                      "ppdus": [{"n_ss": 2, "modulation": "qam16", "cp": "1/16", "n_sym": 3}],
                      "then": {"bw": 80, "lead_us": 24.0, "seed": 88,
                               "ppdus": [{"n_ss": 2, "modulation": "qam64", "cp": "1/8",
                                          "n_sym": 2}]}},
    "commit_80_320": {"bw": 80, "snr_db": 35.0, "taps": 8, "seed": 89,
                      "ppdus": [{"n_ss": 2, "modulation": "qam64", "cp": "1/8", "n_sym": 3}],
                      "then": {"bw": 320, "lead_us": 24.0, "seed": 90,
                               "ppdus": [{"n_ss": 2, "modulation": "qam16", "cp": "1/16",
                                          "n_sym": 2}]}},
}

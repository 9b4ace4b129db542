"""Channel corners: a null on a pilot, correlated columns, the update at the smallest MU."""

# 80 MHz, noise of 0.5 LSB rms per antenna and the preamble at -22 dBFS
QUIET_80 = {"bw": 80, "preamble_dbfs": -22.0, "noise_lsb": 0.5}

# Two equal taps one sample apart, turned so that every antenna pair has its
# null exactly on a pilot: 107 for one stream, -17 for two streams with a
# midamble and the update on, so that the header, MIMO, midamble and refresh
# passes each meet an all-zero estimate on one pilot
NULL_107 = {"kind": "null", "tone": 107}
NULL_MINUS_17 = {"kind": "null", "tone": -17}

# Flat channel whose columns 1 on are column 0 plus 0.25 times a Rayleigh
# column of their own, so the MLTF and MID symbols with a minus sign arrive
# about 12 dB below the preamble
CORRELATED = {"kind": "correlated", "share": 0.25}
LEVEL_14 = {"bw": 80, "preamble_dbfs": -14.0, "snr_db": 38.0}

# With four streams MLTF1 sends about 4 h0 L, 12 dB above the preamble, so
# the preamble sits at -20 dBFS to keep MLTF1 clear of clipping
LEVEL_20 = dict(LEVEL_14, preamble_dbfs=-20.0)

# Four streams of 4096-QAM through a random unitary flat channel, with the
# update on at MU 0 and 1, which TRACK stores as 2, and off on the same
# samples. No sure soft bit may be of the wrong sign.
UNITARY = {"kind": "unitary"}
OFF = {"enable": 0, "mu": 4}
SMALL_MU = dict(QUIET_80, sure_mismatch_fraction=0.0)
QAM4096_6 = {"n_ss": 4, "modulation": "qam4096", "cp": "1/16", "n_sym": 6, "channel": UNITARY}

CASES = {
    "null_pilot_80": dict(QUIET_80, seed=171,
                          ppdus=[{"n_ss": 1, "modulation": "qam16", "cp": "1/8", "n_sym": 4,
                                  "channel": NULL_107}]),
    # The noise of this seed leaves the smoothed header estimate of tone 107
    # within 0.45 LSB of zero on all four antennas, so it rounds to zero
    # everywhere and the header pass meets an all-zero P. The stimulus stops
    # if a change of the model or channel loses that draw.
    "null_pilot_hdr_80": dict(QUIET_80, seed=1526, hdr_zero_tone=107,
                              ppdus=[{"n_ss": 1, "modulation": "qam16", "cp": "1/8", "n_sym": 4,
                                      "channel": NULL_107}]),
    "null_pilot_mimo_80": dict(QUIET_80, seed=172,
                               ppdus=[{"n_ss": 2, "modulation": "qam16", "cp": "1/16",
                                       "n_sym": 17, "mid": 16, "channel": NULL_MINUS_17,
                                       "track": {"enable": 1, "mu": 4}}]),
    "correlated_2ss_80": dict(LEVEL_14, seed=180,
                              ppdus=[{"n_ss": 2, "modulation": "qpsk", "cp": "1/16", "n_sym": 3,
                                      "channel": CORRELATED}]),
    "correlated_mid_2ss_80": dict(LEVEL_14, seed=174,
                                  ppdus=[{"n_ss": 2, "modulation": "qpsk", "cp": "1/16",
                                          "n_sym": 17, "mid": 16, "channel": CORRELATED}]),
    "correlated_mid_4ss_80": dict(LEVEL_20, seed=178,
                                  ppdus=[{"n_ss": 4, "modulation": "qpsk", "cp": "1/16",
                                          "n_sym": 17, "mid": 16, "channel": CORRELATED}]),
    "track_mu0_80": dict(SMALL_MU, seed=187,
                         ppdus=[dict(QAM4096_6, track={"enable": 1, "mu": 0})]),
    "track_mu0_off_80": dict(SMALL_MU, seed=187, ppdus=[dict(QAM4096_6, track=OFF)]),
    "track_mu1_80": dict(SMALL_MU, seed=176,
                         ppdus=[dict(QAM4096_6, track={"enable": 1, "mu": 1})]),
    "track_mu1_off_80": dict(SMALL_MU, seed=176, ppdus=[dict(QAM4096_6, track=OFF)]),
}

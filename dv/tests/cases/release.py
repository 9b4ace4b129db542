"""Release 1.0.1 cases: an abort inside the noise pass, refused carrier commits, tracker share."""

N_320 = 2048
PPDU_END_1_SYMBOL_320 = 2 * N_320 + 25 * N_320 // 4 + N_320 + N_320 // 16

# PPDU A stops 5600 samples after its T0, inside the HDR symbol. The loss
# window falls below the limit 7N/8 to N later, so A is aborted while the
# estimator runs its noise pass on LTF1 and LTF2 (about 7055 to 7979 samples
# after T0 by the header timing at 2048 points). B's STF starts 8448 samples
# after A's T0, about 3 us after the abort and behind the model's loss block.
CUT_320 = 5600
NEXT_STF_320 = 8448

CASES = {
    "abort_ltf2_320": {
        "bw": 320, "snr_db": 35.0, "taps": 4, "seed": 111,
        "gap_us": [(NEXT_STF_320 - PPDU_END_1_SYMBOL_320) / 320.0, 16.0],
        "ppdus": [{"n_ss": 1, "modulation": "qpsk", "cp": "1/16", "n_sym": 1,
                   "cut_at": CUT_320},
                  {"n_ss": 2, "modulation": "qam16", "cp": "1/16", "n_sym": 2}]},

    # Two PPDUs 24 us apart at the settings committed before the refusals,
    # with PPDU_DONE and COMMIT_REFUSED enabled
    "refused_commit_80": {
        "bw": 80, "snr_db": 30.0, "taps": 4, "gap_us": 24.0, "seed": 112,
        "irq_enable": 0x21,
        "ppdus": [{"n_ss": 2, "modulation": "qpsk", "cp": "1/4", "n_sym": 2},
                  {"n_ss": 1, "modulation": "qam16", "cp": "1/8", "n_sym": 2}]},

    # The accuracy target's conditions (4x4 4096-QAM, CP 1/16, 16 taps, 40 dB)
    # on six channels of six data symbols, for the tracker's share on the design
    "tracker_80": {"bw": 80, "snr_db": 40.0, "taps": 16, "seed": 113,
                   "ppdus": [{"n_ss": 4, "modulation": "qam4096", "cp": "1/16",
                              "n_sym": 6}] * 6},
}

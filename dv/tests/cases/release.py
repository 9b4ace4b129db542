"""Release 1.0.1 cases: an abort inside the noise pass, refused carrier commits, tracker share."""

N_320 = 2048
PPDU_END_1_SYMBOL_320 = 2 * N_320 + 25 * N_320 // 4 + N_320 + N_320 // 16

# PPDU A stops 5197 samples after its T0, inside the HDR symbol. The loss
# check judges no window with more than N/4 MLTF samples, so the last window
# before MLTF1 that it judges ends at most 7167 samples after T0. A lead of
# 2630 samples puts T0 70 samples past the ingress's grid of N/8 sub-blocks,
# which starts at the carrier commit a few samples after reset, so that
# window ends about 7100 samples after T0, below the limit with about 1900
# silent samples, while the window before it still holds about 400 signal
# samples. A is therefore aborted while the estimator runs its noise pass on
# LTF1 and LTF2 (about 7055 to 7979 samples after T0 by the header timing at
# 2048 points). B's STF starts 8448 samples after A's T0, behind the abort.
LEAD_US_320 = 2630 / 320.0
CUT_320 = 5197
NEXT_STF_320 = 8448

CASES = {
    "abort_ltf2_320": {
        "bw": 320, "snr_db": 35.0, "taps": 4, "seed": 111, "lead_us": LEAD_US_320,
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

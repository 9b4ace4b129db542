"""Decision-directed update cases: accuracy, benefit, timing, streams, toggling, aborts and stalls."""
from dv.model import air

ON = {"enable": 1, "mu": 4}
OFF = {"enable": 0, "mu": 4}
QAM4096 = {"n_ss": 4, "modulation": "qam4096", "cp": "1/16"}
QAM64 = {"n_ss": 4, "modulation": "qam64", "cp": "1/16"}

# The accuracy target's conditions over 200 data symbols at 2048 points, with
# the channel of the midamble tests, static and at 100 Hz
TRACKING = {"bw": 320, "snr_db": 40.0, "taps": 16, "seed": 124}
BENEFIT = dict(TRACKING, doppler_hz=100.0)

# The requirements' accuracy case at 512 points, with enough symbols for the
# update to settle
STATIC = {"bw": 80, "snr_db": 40.0, "taps": 16, "seed": 142,
          "ppdus": [dict(QAM4096, n_sym=32)] * 2}

# One PPDU per CP, each with one midamble, as in the midamble timing cases
EACH_CP = [{"n_ss": 4, "modulation": "qam64", "cp": "1/16", "n_sym": 18, "mid": 16, "track": ON},
           {"n_ss": 2, "modulation": "qam16", "cp": "1/8", "n_sym": 18, "mid": 16, "track": ON},
           {"n_ss": 1, "modulation": "qpsk", "cp": "1/4", "n_sym": 18, "mid": 16, "track": ON}]

# Update settings written into TRACK before each PPDU, and a second value
# written in the middle of the PPDU that the PPDU must not take
TOGGLE = [dict(QAM4096, n_sym=8, track=ON),
          dict(QAM4096, n_sym=8, track=OFF),
          dict(QAM4096, n_sym=8, track={"enable": 1, "mu": 6}, track_during=OFF),
          dict(QAM4096, n_sym=8, track=OFF, track_during=ON)]

# PPDU A is cut at a whole block of N samples from T0 inside data symbol
# ABORT_SYMBOL, so the signal loss aborts it about N samples later. The
# decoder is stalled before that, so the reader is still catching up, one
# symbol after another, when the abort comes. PPDU B's STF starts N/2 after
# the first silent block.
N_80 = 512
ABORT_A = {"n_ss": 4, "modulation": "qam1024", "cp": "1/16", "n_sym": 16, "track": ON}
ABORT_SYMBOL = 9
ABORT_CUT = -(-air.NUMEROLOGY[80].data_start(ABORT_SYMBOL, 0) // N_80) * N_80
ABORT_NEXT_STF = ABORT_CUT + N_80 + N_80 // 2
ABORT_A_END = air.NUMEROLOGY[80].ppdu_end(16, 0)
ABORT_STALL_US = 25.0
ABORT_STALL_END = ABORT_CUT - N_80 // 2
ABORT_STALL_FROM_US = (ABORT_STALL_END - ABORT_A_END) / 80.0 - ABORT_STALL_US

# The decoder stall of the training-start case starts 15 us before A's last
# sample and ends 20 us after it. B's LTF1 has then been in the ingress
# buffer for about 5 us.
TRAIN_WAIT_STALL_FROM_US = -15.0
TRAIN_WAIT_STALL_US = 35.0

# Stalls inside data symbols at 2048 points, as in the two-lane cases
N_SYM_320 = 24
LONG = dict(QAM4096, n_sym=N_SYM_320, track=ON)
READ_LEAD_US = 4.2


def stall(symbol, us, n_sym=N_SYM_320, n_fft=2048, cp=128, rate=320):
    from_end = (symbol + 1 - n_sym) * (n_fft + cp) / rate + READ_LEAD_US
    return {"ppdu": 0, "from_end_us": round(from_end, 3), "us": us}


# The same stalls with a midamble every 16 symbols, from data symbol 10, so
# that the reader is still catching up when it reaches the midamble after
# symbol 15. The update off gives the cost of the refresh wait at the MID reads.
N_SYM_MID = 48
MID_PERIOD = 16
MID_STALL_SYMBOL = 10
LONG_MID = dict(QAM4096, n_sym=N_SYM_MID, mid=MID_PERIOD, track=ON)


def stall_mid(symbol, us, n_sym=N_SYM_MID, period=MID_PERIOD, n_ss=4):
    num = air.NUMEROLOGY[320]
    symbol_end = num.data_start(symbol, 0, period, n_ss) + num.n_fft
    from_end_samples = symbol_end - num.ppdu_end(n_sym, 0, period, n_ss)
    from_end = from_end_samples * 1e6 / num.sample_rate + READ_LEAD_US
    return {"ppdu": 0, "from_end_us": round(from_end, 3), "us": us}


# A stall of about three symbol periods from data symbol 3 at 512 points.
# With 1024-QAM the framer's FIFOs hold little more than one symbol, so the
# reader falls two symbols behind, and back-to-back reading after the stall
# must hold it at the upper pilots.
HOLD = {"n_ss": 4, "modulation": "qam1024", "cp": "1/16", "n_sym": 16, "track": ON}

CASES = {
    # Accuracy on a static channel and at 100 Hz
    "accuracy_320": dict(TRACKING, ppdus=[dict(QAM4096, n_sym=200, mid=32, track=ON)]),
    "doppler_320": dict(TRACKING, doppler_hz=100.0,
                        ppdus=[dict(QAM4096, n_sym=200, mid=32, track=ON)]),

    # Benefit at 100 Hz with 64-QAM: midambles and update, update alone, neither
    "benefit_both_320": dict(BENEFIT, ppdus=[dict(QAM64, n_sym=200, mid=32, track=ON)]),
    "benefit_update_320": dict(BENEFIT, ppdus=[dict(QAM64, n_sym=200, track=ON)]),
    "benefit_none_320": dict(BENEFIT, ppdus=[dict(QAM64, n_sym=200)]),

    # Static channel with the update on and off
    "static_on_80": dict(STATIC, ppdus=[dict(p, track=ON) for p in STATIC["ppdus"]]),
    "static_off_80": dict(STATIC, ppdus=[dict(p, track=OFF) for p in STATIC["ppdus"]]),

    # Weight timing and latency with the update on
    "timing_80": {"bw": 80, "snr_db": 35.0, "taps": 4, "seed": 143, "ppdus": EACH_CP},
    "timing_320": {"bw": 320, "snr_db": 35.0, "taps": 4, "seed": 144, "ppdus": EACH_CP},

    # One to four streams
    "streams_80": {"bw": 80, "snr_db": 35.0, "taps": 8, "seed": 145,
                   "ppdus": [{"n_ss": 1, "modulation": "qam64", "cp": "1/16", "n_sym": 6,
                              "track": ON},
                             {"n_ss": 2, "modulation": "qam256", "cp": "1/8", "n_sym": 6,
                              "track": {"enable": 1, "mu": 3}},
                             {"n_ss": 3, "modulation": "qam16", "cp": "1/4", "n_sym": 18,
                              "mid": 16, "track": ON},
                             {"n_ss": 4, "modulation": "qam64", "cp": "1/16", "n_sym": 6,
                              "track": {"enable": 1, "mu": 5}}]},
    "streams_320": {"bw": 320, "snr_db": 35.0, "taps": 8, "seed": 146,
                    "ppdus": [{"n_ss": 1, "modulation": "qam256", "cp": "1/16", "n_sym": 5,
                               "track": ON},
                              {"n_ss": 2, "modulation": "qam64", "cp": "1/8", "n_sym": 5,
                               "track": ON},
                              {"n_ss": 3, "modulation": "qam16", "cp": "1/16", "n_sym": 5,
                               "track": ON},
                              {"n_ss": 4, "modulation": "qam64", "cp": "1/4", "n_sym": 5,
                               "track": ON}]},

    # The update switched between PPDUs, and written once inside each of the
    # last two
    "toggle_80": {"bw": 80, "snr_db": 40.0, "taps": 16, "seed": 147, "ppdus": TOGGLE},

    "abort_80": {"bw": 80, "snr_db": 40.0, "taps": 8, "seed": 148, "abort_beats": 1,
                 "gap_us": [(ABORT_NEXT_STF - ABORT_A_END) / 80.0, 16.0],
                 "llr_hold": {"ppdu": 0, "from_end_us": round(ABORT_STALL_FROM_US, 3),
                              "us": ABORT_STALL_US},
                 "ppdus": [dict(ABORT_A, cut_at=ABORT_CUT),
                           {"n_ss": 2, "modulation": "qam64", "cp": "1/8", "n_sym": 6,
                            "track": ON}]},

    # B follows A at once, with the decoder held over A's end until B's LTF1
    # has arrived. B's LTF1 is written while A's last data symbol is read.
    "train_wait_80": {"bw": 80, "snr_db": 40.0, "taps": 8, "seed": 151, "gap_us": [0.0, 16.0],
                      "llr_hold": {"ppdu": 0, "from_end_us": TRAIN_WAIT_STALL_FROM_US,
                                   "us": TRAIN_WAIT_STALL_US},
                      "ppdus": [dict(ABORT_A, n_sym=8),
                                {"n_ss": 2, "modulation": "qam64", "cp": "1/8", "n_sym": 6,
                                 "track": ON}]},

    "stall_2us_320": {"bw": 320, "snr_db": 40.0, "taps": 8, "seed": 149,
                      "llr_hold": stall(1, 2.0), "ppdus": [LONG]},
    "stall_5us_320": {"bw": 320, "snr_db": 40.0, "taps": 8, "seed": 149,
                      "llr_hold": stall(1, 4.7), "ppdus": [LONG]},
    "stall_10us_320": {"bw": 320, "snr_db": 40.0, "taps": 8, "seed": 149,
                       "llr_hold": stall(12, 10.0), "ppdus": [dict(LONG, may_overflow=True)]},

    "stall_mid_2us_320": {"bw": 320, "snr_db": 40.0, "taps": 8, "seed": 152,
                          "llr_hold": stall_mid(MID_STALL_SYMBOL, 2.0), "ppdus": [LONG_MID]},
    "stall_mid_5us_320": {"bw": 320, "snr_db": 40.0, "taps": 8, "seed": 152,
                          "llr_hold": stall_mid(MID_STALL_SYMBOL, 4.7), "ppdus": [LONG_MID]},
    "stall_mid_10us_320": {"bw": 320, "snr_db": 40.0, "taps": 8, "seed": 152,
                           "llr_hold": stall_mid(MID_STALL_SYMBOL, 10.0),
                           "ppdus": [dict(LONG_MID, may_overflow=True)]},
    "stall_mid_5us_off_320": {"bw": 320, "snr_db": 40.0, "taps": 8, "seed": 152,
                              "llr_hold": stall_mid(MID_STALL_SYMBOL, 4.7),
                              "ppdus": [dict(LONG_MID, track=OFF)]},
    "stall_mid_10us_off_320": {"bw": 320, "snr_db": 40.0, "taps": 8, "seed": 152,
                               "llr_hold": stall_mid(MID_STALL_SYMBOL, 10.0),
                               "ppdus": [dict(LONG_MID, track=OFF, may_overflow=True)]},

    # One stream has one MID symbol a midamble, whose slack no longer absorbs
    # the backlog of a 10 us stall
    "stall_mid_10us_1ss_320": {"bw": 320, "snr_db": 40.0, "taps": 8, "seed": 153,
                               "llr_hold": stall_mid(MID_STALL_SYMBOL, 10.0, n_ss=1),
                               "ppdus": [dict(LONG_MID, n_ss=1, may_overflow=True)]},
    "stall_mid_10us_1ss_off_320": {"bw": 320, "snr_db": 40.0, "taps": 8, "seed": 153,
                                   "llr_hold": stall_mid(MID_STALL_SYMBOL, 10.0, n_ss=1),
                                   "ppdus": [dict(LONG_MID, n_ss=1, track=OFF,
                                                  may_overflow=True)]},

    "hold_80": {"bw": 80, "snr_db": 40.0, "taps": 8, "seed": 150,
                "llr_hold": stall(3, 20.0, n_sym=16, n_fft=512, cp=32, rate=80),
                "ppdus": [HOLD]},

    # Back-to-back runs with M = 16 and the update on: four PPDUs, and the
    # requirements' fifty
    "throughput_320": {"bw": 320, "snr_db": 40.0, "taps": 16, "gap_us": 0.0, "lead_us": 8.0,
                       "repeat": 4, "seed": 125,
                       "ppdus": [dict(QAM4096, n_sym=200, mid=16, track=ON)]},
    "throughput": {"bw": 320, "snr_db": 40.0, "taps": 16, "gap_us": 0.0, "lead_us": 8.0,
                   "repeat": 50, "seed": 66,
                   "ppdus": [dict(QAM4096, n_sym=200, mid=16, track=ON)]},
}

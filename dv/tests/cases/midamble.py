"""Midamble cases: weight timing, throughput, tracking accuracy, the length limit and corners."""
from dv.model import air

CP_CODES = {"1/16": 0, "1/8": 1, "1/4": 2}
QAM4096 = {"n_ss": 4, "modulation": "qam4096", "cp": "1/16"}


def length_limit(bw, cp, n_ss, period):
    """Largest n_sym whose data and midamble samples fit the header's length rule."""
    num = air.NUMEROLOGY[bw]
    return max(n for n in range(1, 513) if num.payload_fits(n, CP_CODES[cp], period, n_ss))


# One midamble per PPDU, then two data symbols, at each CP
EACH_CP = [{"n_ss": 4, "modulation": "qam64", "cp": "1/16", "n_sym": 18, "mid": 16},
           {"n_ss": 2, "modulation": "qam16", "cp": "1/8", "n_sym": 18, "mid": 16},
           {"n_ss": 1, "modulation": "qpsk", "cp": "1/4", "n_sym": 18, "mid": 16}]

# The accuracy target's conditions over 200 data symbols at 2048 points
TRACKING = {"bw": 320, "snr_db": 40.0, "taps": 16, "seed": 124}

# Headers just past the length limit over a two-symbol waveform; the header alone
# decides the rejection
def past_limit(n_ss, cp, period, modulation="qpsk"):
    return {"n_ss": n_ss, "modulation": modulation, "cp": cp, "n_sym": 2, "mid": period,
            "hdr_fields": {"n_ss": n_ss, "modulation": modulation, "cp": cp, "mid": period,
                           "n_sym": length_limit(80, cp, n_ss, period) + 1, "ldpc": 0}}


# A PPDU at the length limit, four streams and M = 16, on a channel at the
# delay-spread limit of its CP at 80 MHz (18, 50 and 113 samples). At CP 1/16
# the echoes fill the whole spread. At CP 1/8 and 1/4 one echo at the limit
# with a third of the power keeps the first path the one that fine timing
# follows, and smoothing is off, since it would blur the echo's phase slope
# of 35 and 80 degrees a tone into an EVM far above the drift's share.
def at_limit(cp):
    return {"n_ss": 4, "modulation": "qam16", "cp": cp, "n_sym": length_limit(80, cp, 4, 16),
            "mid": 16}


SPREAD_16 = {"taps": 19, "profile": "uniform"}


def echo(delay):
    return {"profile": [2.0 / 3.0] + [0.0] * (delay - 1) + [1.0 / 3.0], "fading": "phase",
            "smooth_off": 1}


# PPDU A is cut at the first sample of data symbol 15, the last before its
# first midamble. The loss check skips windows over MID symbols, so the cut
# is N + C samples ahead of the midamble, which puts a whole silent window
# just before it, and the signal loss aborts A as the midamble arrives, well
# before the feeder can take the last MID symbol. PPDU B's STF starts N/2
# after the end of the first whole silent block of N samples from A's T0.
N_80 = 512
ABORT_A = {"n_ss": 4, "modulation": "qam16", "cp": "1/16", "n_sym": 24, "mid": 16}
ABORT_CUT = air.NUMEROLOGY[80].data_start(15, 0, 16, 4) - N_80 // 16
ABORT_NEXT_STF = (-(-ABORT_CUT // N_80) + 1) * N_80 + N_80 // 2
ABORT_A_END = air.NUMEROLOGY[80].ppdu_end(24, 0, 16, 4)

# The decoder is held for 30 us from the first sample of data symbol 15, the
# last before the midamble, so the reader stops while the two MID symbols and
# data symbol 16 arrive
STALL_PPDU = {"n_ss": 2, "modulation": "qam64", "cp": "1/16", "n_sym": 24, "mid": 16}
STALL_FROM_US = -(air.NUMEROLOGY[80].ppdu_end(24, 0, 16, 2)
                  - air.NUMEROLOGY[80].data_start(15, 0, 16, 2) + N_80 // 16) / 80.0

CASES = {
    "timing_80": {"bw": 80, "snr_db": 35.0, "taps": 4, "seed": 121, "ppdus": EACH_CP},
    "timing_160": {"bw": 160, "snr_db": 35.0, "taps": 4, "seed": 122, "ppdus": EACH_CP},
    "timing_320": {"bw": 320, "snr_db": 35.0, "taps": 4, "seed": 123, "ppdus": EACH_CP},

    # Ten copies of one PPDU back to back, 16 us apart as in targets.throughput
    "throughput_320": {"bw": 320, "snr_db": 40.0, "taps": 16, "gap_us": 0.0, "lead_us": 8.0,
                       "repeat": 4, "seed": 125,
                       "ppdus": [dict(QAM4096, n_sym=200, mid=16)]},

    # Static and 100 Hz channels with M = 32, and the 100 Hz channel again
    # without midambles; the same seed draws the same channel
    "accuracy_320": dict(TRACKING, ppdus=[dict(QAM4096, n_sym=200, mid=32)]),
    "doppler_320": dict(TRACKING, doppler_hz=100.0, ppdus=[dict(QAM4096, n_sym=200, mid=32)]),
    "doppler_nomid_320": dict(TRACKING, doppler_hz=100.0, ppdus=[dict(QAM4096, n_sym=200)]),

    # Length rule: rejections at each CP and for three other stream counts and
    # periods, then a PPDU that is received
    "range_80": {"bw": 80, "snr_db": 35.0, "taps": 4, "seed": 126,
                 "ppdus": [past_limit(4, "1/16", 16), past_limit(4, "1/8", 16),
                           past_limit(4, "1/4", 16), past_limit(1, "1/16", 64),
                           past_limit(2, "1/4", 32), past_limit(3, "1/8", 16),
                           {"n_ss": 2, "modulation": "qam16", "cp": "1/8", "n_sym": 17,
                            "mid": 16}]},
    "limit_fast_80": dict(SPREAD_16, bw=80, snr_db=35.0, offset_ppm=-20.0, ideal_check=True,
                          seed=127, ppdus=[at_limit("1/16")]),
    "limit_slow_80": dict(SPREAD_16, bw=80, snr_db=35.0, offset_ppm=20.0, ideal_check=True,
                          seed=128, ppdus=[at_limit("1/16")]),
    "limit_cp8_80": dict(echo(50), bw=80, snr_db=35.0, offset_ppm=-20.0, ideal_check=True,
                         seed=129, ppdus=[at_limit("1/8")]),
    "limit_cp4_80": dict(echo(113), bw=80, snr_db=35.0, offset_ppm=20.0, ideal_check=True,
                         seed=130, ppdus=[at_limit("1/4")]),

    # Every stream count with each period at 512 and 2048 points
    "streams_80": {"bw": 80, "snr_db": 35.0, "taps": 8, "seed": 131,
                   "ppdus": [{"n_ss": 1, "modulation": "qam64", "cp": "1/16", "n_sym": 33,
                              "mid": 16},
                             {"n_ss": 2, "modulation": "qam16", "cp": "1/8", "n_sym": 33,
                              "mid": 32},
                             {"n_ss": 3, "modulation": "qpsk", "cp": "1/4", "n_sym": 65,
                              "mid": 64},
                             {"n_ss": 4, "modulation": "qam256", "cp": "1/16", "n_sym": 33,
                              "mid": 16}]},
    "streams_320": {"bw": 320, "snr_db": 35.0, "taps": 8, "seed": 132,
                    "ppdus": [{"n_ss": 1, "modulation": "qam16", "cp": "1/8", "n_sym": 65,
                               "mid": 64},
                              {"n_ss": 2, "modulation": "qam256", "cp": "1/16", "n_sym": 17,
                               "mid": 16},
                              {"n_ss": 3, "modulation": "qam64", "cp": "1/16", "n_sym": 33,
                               "mid": 32},
                              {"n_ss": 4, "modulation": "qam64", "cp": "1/4", "n_sym": 17,
                               "mid": 16}]},

    # n_sym a multiple of M (no midamble at the end), M above n_sym and equal to
    # it (none at all), and a midamble with only the last data symbol after it
    "edges_80": {"bw": 80, "snr_db": 35.0, "taps": 8, "seed": 133,
                 "ppdus": [{"n_ss": 2, "modulation": "qam16", "cp": "1/16", "n_sym": 32,
                            "mid": 16},
                           {"n_ss": 1, "modulation": "qpsk", "cp": "1/8", "n_sym": 40, "mid": 64},
                           {"n_ss": 4, "modulation": "qam64", "cp": "1/16", "n_sym": 16,
                            "mid": 16},
                           {"n_ss": 3, "modulation": "qam16", "cp": "1/4", "n_sym": 33,
                            "mid": 32}]},

    "abort_80": {"bw": 80, "snr_db": 35.0, "taps": 4, "seed": 134, "abort_beats": 1,
                 "gap_us": [(ABORT_NEXT_STF - ABORT_A_END) / 80.0, 16.0],
                 "ppdus": [dict(ABORT_A, cut_at=ABORT_CUT),
                           {"n_ss": 2, "modulation": "qam16", "cp": "1/8", "n_sym": 18,
                            "mid": 16}]},
    "stall_80": {"bw": 80, "snr_db": 35.0, "taps": 8, "seed": 135,
                 "llr_hold": {"ppdu": 0, "from_end_us": round(STALL_FROM_US, 3), "us": 30.0},
                 "ppdus": [STALL_PPDU,
                           {"n_ss": 1, "modulation": "qam16", "cp": "1/4", "n_sym": 3}]},

    # CFO at the limit and just past it, where the STF angle wraps
    "cfo_wrap_80": {"bw": 80, "snr_db": 30.0, "taps": 4, "cfo_hz": [1.25e6, -1.26e6],
                    "gap_us": 4.0, "seed": 137,
                    "ppdus": [{"n_ss": 2, "modulation": "qpsk", "cp": "1/4", "n_sym": 17,
                               "mid": 16}] * 2},

    # No gap: each STF enters while the previous PPDU's midamble and last data
    # symbol are still in the pipeline
    "overlap_80": {"bw": 80, "snr_db": 35.0, "taps": 8, "gap_us": 0.0, "overlap": 1, "seed": 136,
                   "ppdus": [{"n_ss": 4, "modulation": "qam64", "cp": "1/16", "n_sym": 17,
                              "mid": 16},
                             {"n_ss": 2, "modulation": "qam256", "cp": "1/4", "n_sym": 17,
                              "mid": 16},
                             {"n_ss": 3, "modulation": "qam16", "cp": "1/16", "n_sym": 17,
                              "mid": 16}]},
}

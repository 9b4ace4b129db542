"""Channels longer than the CP 1/16 limit: the FFT window against the true first path."""
import math

from dv.model import air

PREAMBLE_DBFS = -22.0
OFFSET_PPM = 20.0
LONGEST_SYMBOLS = 512
CP_CODES = {f"1/{fraction}": code for code, fraction in air.CP_FRACTION.items()}

# Three Rayleigh paths of 0.3, 1 and 0.3 of the power, independent for each
# antenna pair (accuracy page, FFT window placement), delays in samples
THREE_PATH_DELAYS = {80: (0, 40, 112), 320: (0, 160, 448)}
THREE_PATH_POWERS = (0.3, 1.0, 0.3)


def drift(bw, cp):
    """Worst drift of a PPDU of the CP: the sampling offset times the longest PPDU, rounded up."""
    num = air.NUMEROLOGY[bw]
    return math.ceil(OFFSET_PPM * 1e-6 * num.ppdu_end(LONGEST_SYMBOLS, CP_CODES[cp]))


def spread_limit(bw, cp):
    """Delay-spread limit: the CP less N/64 less the worst drift."""
    num = air.NUMEROLOGY[bw]
    return num.cp_len(CP_CODES[cp]) - num.n_fft // 64 - drift(bw, cp)


def window_budget(bw, cp):
    """T0 less the first path that keeps every path of a channel at the limit clean.

    A path tau samples after T0 is clean while -N/64 <= tau <= CP - N/64 holds
    with the drift taken off both ends. The first path (tau = -e for a T0 e
    samples late) gives e <= N/64 - drift, and the last, at the limit, gives
    e >= 0.
    """
    return 0, air.NUMEROLOGY[bw].n_fft // 64 - drift(bw, cp)


def three_path(bw):
    delays = THREE_PATH_DELAYS[bw]
    profile = [0.0] * (delays[-1] + 1)
    for delay, power in zip(delays, THREE_PATH_POWERS):
        profile[delay] = power
    return {"profile": profile, "t0_spread": delays[-1]}


def equal_taps(bw, cp):
    limit = spread_limit(bw, cp)
    return {"taps": limit + 1, "profile": "uniform", "t0_spread": limit}


def long_case(bw, cp, channel, seed, count, snr_db, **case):
    """PPDUs of one 16-QAM stream and four data symbols, each on a new draw of the channel.

    The preamble sits at -22 dBFS on every antenna and the PPDUs are N
    samples of noise apart. The report's T0 and CFO are compared with the
    model's within the channel's length (t0_spread), as on the dense channels.
    """
    n_fft = air.NUMEROLOGY[bw].n_fft
    ppdu = {"n_ss": 1, "modulation": "qam16", "cp": cp, "n_sym": 4}
    return dict({"bw": bw, "seed": seed, "preamble_dbfs": PREAMBLE_DBFS, "snr_db": snr_db,
                 "gap_us": n_fft / bw, "ppdus": [ppdu] * count}, **channel, **case)


def accuracy_case(bw, channel, seed, count):
    """35 dB at CP 1/4, the tap EVM within 1 dB of the ideal-timing model."""
    return long_case(bw, "1/4", channel, seed, count, 35.0, ideal_check=True,
                     ideal_margin_db=1.0)


def budget_case(bw, seed, count):
    """10 dB on equal taps at the CP 1/8 limit, the report's T0 within the window budget."""
    return long_case(bw, "1/8", equal_taps(bw, "1/8"), seed, count, 10.0,
                     t0_truth_check=True, t0_truth_range=window_budget(bw, "1/8"))


CASES = {
    "three_path_80": accuracy_case(80, three_path(80), 201, 16),
    "three_path_320": accuracy_case(320, three_path(320), 202, 12),
    "equal_80": accuracy_case(80, equal_taps(80, "1/4"), 203, 16),
    "equal_320": accuracy_case(320, equal_taps(320, "1/4"), 204, 12),
    "cp8_80": budget_case(80, 205, 24),
    "cp8_320": budget_case(320, 206, 16),
}

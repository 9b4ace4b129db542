"""Robustness cases: lone STFs, a PPDU cut before its last symbol, late arming, exact header
timeouts and one-cycle resets."""
import math

import numpy as np

from dv.model import air

QPSK = {"n_ss": 1, "modulation": "qpsk", "cp": "1/16"}
BPSK_1 = {"n_ss": 1, "modulation": "bpsk", "cp": "1/16", "n_sym": 1}

# Noise of 0.5 LSB rms on I and on Q, preamble at -22 dBFS. Behind the lone
# STFs the PPDUs sit at -30 dBFS, so that their SNR stays near the 40 dB at
# which the design's tap EVM is bounded by the model's.
NOISE_LSB = 0.5
LEVEL_DBFS = -22.0
BEHIND_DBFS = -30.0


def snr_for_noise(bw, level_dbfs=LEVEL_DBFS, noise_lsb=NOISE_LSB):
    """Per-tone SNR that leaves noise_lsb rms per part once the PPDU sits at level_dbfs."""
    num = air.NUMEROLOGY[bw]
    total = 2048.0 ** 2 * 10.0 ** (level_dbfs / 10.0)
    noise = 2.0 * noise_lsb ** 2
    return 10.0 * math.log10(num.n_fft / num.n_occ * (total - noise) / noise)


def quiet(bw, level_dbfs=LEVEL_DBFS, **case):
    """A flat channel and the noise floor above."""
    return dict({"bw": bw, "snr_db": snr_for_noise(bw, level_dbfs), "level_dbfs": level_dbfs,
                 "taps": 1}, **case)


def lone_stfs(count, seed, bw=160):
    """Each PPDU behind a lone STF of -28 to -16 dBFS, 2N to 3N samples of noise apart."""
    rng = np.random.default_rng(seed)
    n_fft = air.NUMEROLOGY[bw].n_fft
    gaps = rng.integers(2 * n_fft, 3 * n_fft + 1, count)
    levels = rng.uniform(-28.0, -16.0, count)
    return quiet(bw, BEHIND_DBFS, seed=seed, lead_us=40.0, gap_us=40.0,
                 lone_stfs=[(i, int(gaps[i]), round(float(levels[i]), 2)) for i in range(count)],
                 ppdus=[dict(QPSK, n_sym=2)] * count)


# CTRL.ENABLE cleared at STF sample 79 and set again around the STF's end (512 samples)
ARM_POINTS = [400, 480, 508, 512, 516, 520, 524, 526, 528, 530, 532, 533, 536, 544, 560, 600]

# HDR_TIMEOUT values, each with answers in and just past its expiry cycle and two
# PPDUs without an answer, whose STATUS polls start on either parity
TIMEOUTS = [0, 1, 2, 20]


def exact_timeouts():
    ppdus = []
    for timeout in TIMEOUTS:
        ppdus += [dict(BPSK_1, hdr_timeout=timeout, hdr_after=timeout + 1),
                  dict(BPSK_1, hdr_timeout=timeout, hdr_after=timeout + 2, hdr_answer="late"),
                  dict(BPSK_1, hdr_timeout=timeout, hdr_answer="none"),
                  dict(BPSK_1, hdr_timeout=timeout, hdr_answer="none")]
    return ppdus


CASES = {
    "lone_stf_160": lone_stfs(24, 137),
    "cut_last_80": quiet(80, seed=132, gap_us=16.0, abort_beats=3,
                         ppdus=[dict(QPSK, n_sym=3, cut_symbol=2)] * 3),
    # One data symbol, missing, behind MLTF4 at T0 = 8, 16 and 24 modulo N/8:
    # every window wholly in the silence ends after the last sample, so only
    # a window that still holds 8 to 24 MLTF4 samples can catch the cut. No
    # beat of these PPDUs leaves before the abort, so none owes an abort beat.
    "cut_single_80": quiet(80, seed=303, lead_us=8.1, gap_us=[15.7, 15.7, 16.0], abort_beats=0,
                           ppdus=[dict(QPSK, n_sym=1, cut_symbol=0)] * 3),
    "late_arm_80": {"bw": 80, "snr_db": 35.0, "level_dbfs": LEVEL_DBFS, "taps": 1, "seed": 133,
                    "ppdus": [dict(QPSK, n_sym=2, may_miss=True, enable_off_stf=79,
                              enable_on_stf=point) for point in ARM_POINTS]},
    "hdr_exact_80": {"bw": 80, "snr_db": 30.0, "seed": 134, "ppdus": exact_timeouts()},
    "reset_80": {"bw": 80, "snr_db": 35.0, "seed": 135, "gap_us": 4.0,
                 "ppdus": [dict(QPSK, n_sym=3)] * 3},
}

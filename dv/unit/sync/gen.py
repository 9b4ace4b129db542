#!/usr/bin/env python3
"""Stimulus and expected values for the sync testbench."""
import argparse
import sys
from pathlib import Path

import numpy as np

import model

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))
from dv.model import air, rx  # noqa: E402

THRESH = 0x8000
PLATEAU = 24
WINDOW = 77
DET_SLACK = 4
FULL_SCALE = 2047
BANDWIDTH = {0: 80, 1: 160, 2: 320}

# Channels of this many taps of equal mean power, complex Gaussian and drawn anew for every
# antenna, at the delays 0 to the count less one
class EqualTaps(int):
    pass


# Rayleigh paths of the given mean powers, drawn anew for every antenna
class RayleighPaths(tuple):
    pass


# The accuracy page's three-path example, at 80 and at 320 MHz
THREE_PATHS = {0: RayleighPaths(((0, 0.3), (40, 1.0), (112, 0.3))),
               2: RayleighPaths(((0, 0.3), (160, 1.0), (448, 0.3)))}


# name, bandwidth, antenna mask, SNR dB, CFO Hz, taps (delay, amplitude) or EqualTaps, level dBFS,
# first count, content (ppdu, stf only, lone stf before noise, noise, tone) and whether the
# detector is armed
CASES = [
    ("flat80", 0, 0xF, 20.0, 300e3, [(0, 1.0)], -12.0, 0, "ppdu", 1),
    ("multi80", 0, 0xF, 10.0, -1.2e6, [(0, 0.5), (4, 1.0), (9, 0.6), (17, 0.3)], -20.0, 5000, "ppdu", 1),
    ("wrap80", 0, 0x1, 15.0, 1.245e6, [(0, 1.0), (3, 0.4)], -6.0, 0xFFFFF800, "ppdu", 1),
    ("mask160", 1, 0x5, 12.0, 0.5e6, [(0, 0.7), (6, 1.0), (20, 0.4)], -15.0, 123456, "ppdu", 1),
    ("flat320", 2, 0xF, 15.0, -0.7e6, [(0, 1.0)], -12.0, 77, "ppdu", 1),
    ("early320", 2, 0xF, 20.0, 1.0e6, [(0, 0.95), (60, 1.0), (75, 0.5)], -18.0, 0x7FFFF000, "ppdu", 1),
    ("multi320", 2, 0xF, 10.0, -1.249e6, [(0, 0.6), (12, 1.0), (40, 0.5), (90, 0.25)], -25.0, 99, "ppdu", 1),
    ("edge320", 2, 0x3, 15.0, -1.25e6, [(0, 1.0), (5, 0.5)], -30.0, 4242, "ppdu", 1),
    ("disarmed80", 0, 0xF, 20.0, 0.0, [(0, 1.0)], -12.0, 0, "ppdu", 0),
    ("stf80", 0, 0xF, 15.0, 200e3, [(0, 1.0)], -12.0, 0, "stf", 1),
    ("stf320", 2, 0xF, 15.0, -400e3, [(0, 1.0)], -12.0, 0, "stf", 1),
    ("noise80", 0, 0xF, None, 0.0, [], -15.0, 0, "noise", 1),
    ("noise320", 2, 0xF, None, 0.0, [], -15.0, 0, "noise", 1),
    ("restart80", 0, 0xF, 20.0, -500e3, [(0, 1.0)], -12.0, 1000, "ppdu", 1),
    ("restart160", 1, 0x9, 20.0, 800e3, [(0, 1.0), (2, 0.3)], -18.0, 0xFFFFFE00, "ppdu", 1),
    ("review320", 2, 0xF, 40.0, 300e3, [(0, 0.577), (60, 1.0)], -15.0, 31337, "ppdu", 1),
    ("limit80", 0, 0xF, 40.0, -400e3, [(k, 1.0) for k in range(19)], -15.0, 2024, "ppdu", 1),
    ("quiet80", 0, 0xF, 50.0, 150e3, [(0, 1.0), (3, 0.5)], -30.0, 777, "ppdu", 1),
    ("lone160", 1, 0xF, 50.3, 100e3, [(0, 1.0)], -22.0, 5555, "lone", 1),
    ("latearm80", 0, 0xF, 20.0, 0.0, [(0, 1.0)], -22.0, 300, "ppdu", 1),
    ("midarm160", 1, 0xF, 20.0, -200e3, [(0, 1.0), (5, 0.5)], -22.0, 0xFFFFF000, "ppdu", 1),
    ("dense80", 0, 0xF, 10.0, 0.0, EqualTaps(114), -22.0, 4040, "ppdu", 1),
    ("band80", 0, 0xF, 4.0, 0.0, EqualTaps(114), -22.0, 9090, "ppdu", 1),
    ("dense160", 1, 0xF, 20.0, 0.0, EqualTaps(227), -22.0, 1616, "ppdu", 1),
    ("dense320", 2, 0xF, 20.0, 0.0, EqualTaps(454), -22.0, 3232, "ppdu", 1),
    ("tone80", 0, 0xF, 30.0, 0.0, [(0, 1.0)], -22.0, 0xFFFFFF00, "tone", 1),
    ("three80", 0, 0xF, 35.0, 0.0, THREE_PATHS[0], -22.0, 8080, "ppdu", 1),
    ("three320", 2, 0xF, 35.0, 0.0, THREE_PATHS[2], -22.0, 0xFFFFF320, "ppdu", 1),
    ("cp8_80", 0, 0xF, 35.0, 0.0, EqualTaps(51), -22.0, 5180, "ppdu", 1),
    ("cp8_160", 1, 0xF, 35.0, 0.0, EqualTaps(101), -22.0, 10116, "ppdu", 1),
    ("cp8_320", 2, 0xF, 35.0, 0.0, EqualTaps(201), -22.0, 20132, "ppdu", 1),
    ("cp4_80", 0, 0xF, 35.0, 0.0, EqualTaps(114), -22.0, 11480, "ppdu", 1),
    ("cp4_160", 1, 0xF, 35.0, 0.0, EqualTaps(227), -22.0, 22716, "ppdu", 1),
    ("cp4_320", 2, 0xF, 35.0, 0.0, EqualTaps(454), -22.0, 0x7FFFFE00, "ppdu", 1),
]

# Window budget of T0 against the true first path (specification, operating limits, and the
# accuracy page, FFT window placement). A path tau samples after T0 is clean while
# -N/64 + drift <= tau <= CP - N/64 - drift, where the backoff N/64 takes the drift towards
# later windows and the delay-spread limit CP - N/64 - drift that towards earlier ones. The
# first path (tau = t - T0) gives the late bound T0 <= t + N/64 - drift, and the last path,
# D samples after the first, the early bound T0 >= t + D - limit. Each long case is judged
# at the CP whose limit its channel was built for, and checks both bounds. On the three-path
# channel the early bound lies 1 and 5 samples ahead of the first path at 80 and 320 MHz,
# and on equal taps at a limit it lies on the first path itself.
DELAY_LIMIT = {(0, 1): 50, (1, 1): 100, (2, 1): 200, (0, 2): 113, (1, 2): 226, (2, 2): 453}
DRIFT = {(0, 1): 6, (1, 1): 12, (2, 1): 24, (0, 2): 7, (1, 2): 14, (2, 2): 27}
BUDGET_CP = {"three80": 2, "three320": 2, "cp8_80": 1, "cp8_160": 1, "cp8_320": 1,
             "cp4_80": 2, "cp4_160": 2, "cp4_320": 2}

# Cases armed only from this many samples after the start of the STF
ARM_AT = {"latearm80": 524, "midarm160": 400}

# A lone STF is drawn until the ratio band and the floor test would confirm a peak in the noise
# behind it, at most this many times
LONE_DRAWS = 200

# A continuous tone, in tones of the FFT, from the case's lead to its end. Its metric is flat,
# so the ratio band and the level test pass it and only the floor test rejects it. It is drawn
# until the model without the floor test confirms it, at most this many times.
TONE = 100.5
TONE_DRAWS = 20

# The PPDUs on equal taps are drawn until release 1.0.3's rule (the second label within 3/4 to
# 4/3 of the peak and q[p] >= 6 F) would lose them by its floor test alone (dense), or until the
# second label lies between 1/2 and 3/4 of the peak (band). Every draw must pass the level test
# and the floor test of 2 F with a margin, and the dense ones fail the 6 F of the old rule with
# a margin, so the cases do not hang on the rounding of the metric. At the band case's 4 dB
# the golden CFO misses the testbench's 5 kHz bound on about one draw in three, so the draws
# also keep it within CFO_MARGIN_HZ of the true CFO.
DENSE_DRAWS = 300
FLOOR_RULE_RATIO = (0.8, 1.25)
FLOOR_RULE_FLOORS = 6
FLOOR_MARGIN = 0.85
BAND_RATIO = (0.52, 0.73)
LEVEL_MARGIN = 1.25
CLEAR_MARGIN = 1.25
CFO_MARGIN_HZ = 4000

# Cases restarted within the STF, this many STF periods after its start. Every sample
# qualifies from the first complete window on, so the detection index is exact.
RESTART_PERIODS = {"restart80": 4, "restart160": 5}
EXACT_MARGIN = 1.25


def quantize(signal):
    scaled = np.round(signal)
    return (np.clip(scaled.real, -2048, 2047) + 1j * np.clip(scaled.imag, -2048, 2047))


def build(case, rng):
    name, bw, mask, snr_db, cfo_hz, taps, level_db, first_cnt, content, armed = case
    n_fft = model.MODES[bw][0]
    lead = n_fft // 2 + int(rng.integers(0, n_fft // 4))
    rms = FULL_SCALE * 10 ** (level_db / 20)
    if content == "noise":
        total = 4 * n_fft
        noise = (rng.standard_normal((total, 4)) + 1j * rng.standard_normal((total, 4))) / np.sqrt(2)
        return quantize(noise * rms), None, None, lead

    tx = model.preamble(bw, rng)
    if content == "lone":
        # The STF alone, then noise of about 0.5 LSB rms
        tx[n_fft:] = 0.0
    if content == "stf":
        # The STF followed by random symbols instead of the LTF. The level and floor tests
        # pass a full-power signal of noise, so only the ratio band can reject it, and the
        # verdict is the model's, a false alarm on most draws
        tx[n_fft:] = model.unit_power(rng.standard_normal(len(tx) - n_fft)
                                      + 1j * rng.standard_normal(len(tx) - n_fft))
    tail = np.zeros(n_fft // 2)
    if content == "tone":
        tx = np.exp(2j * np.pi * TONE / n_fft * np.arange(len(tx) + n_fft // 2))
        tail = np.zeros(0)
    tx = np.concatenate([np.zeros(lead), tx, tail])
    total = len(tx)
    rx = np.zeros((total, 4), dtype=complex)
    if isinstance(taps, EqualTaps):
        for a in range(4):
            gains = (rng.standard_normal(taps) + 1j * rng.standard_normal(taps)) / np.sqrt(2 * taps)
            rx[:, a] = np.convolve(tx, gains)[:total]
    elif isinstance(taps, RayleighPaths):
        gain = sum(power for _, power in taps)
        for a in range(4):
            for delay, power in taps:
                draw = (rng.standard_normal() + 1j * rng.standard_normal()) / np.sqrt(2)
                rx[delay:, a] += draw * np.sqrt(power / gain) * tx[: total - delay]
    else:
        gain = sum(amp ** 2 for _, amp in taps)
        for a in range(4):
            for delay, amp in taps:
                phase = np.exp(2j * np.pi * rng.random())
                rx[delay:, a] += amp * phase * tx[: total - delay] / np.sqrt(gain)
    n = np.arange(total)
    rx *= np.exp(2j * np.pi * cfo_hz / model.FS[bw] * n)[:, None]
    noise = (rng.standard_normal((total, 4)) + 1j * rng.standard_normal((total, 4))) / np.sqrt(2)
    signal_rms = rms / np.sqrt(1 + 10 ** (-snr_db / 10))
    rx = rx * signal_rms + noise * signal_rms * 10 ** (-snr_db / 20)
    t0_true = lead + n_fft + n_fft // 4
    cfo_true = model.wrap32(round(cfo_hz / model.FS[bw] * 2 ** 32))
    return quantize(rx), t0_true, cfo_true, lead


def confirmed_without(case, rng, samples, lead, test, draws):
    """Draw the case again until fine timing without the given test (level or floor) confirms
    it, so that only that test makes it a false alarm."""
    name, bw, mask = case[0], case[1], case[2]
    for _ in range(draws):
        det = model.detector(samples, mask, bw, THRESH, PLATEAU)
        if det is not None:
            found = model.fine_timing(samples, mask, bw, det[0], WINDOW, det[1], det[2], det[3],
                                      level_test=test != "level",
                                      floor_test=test != "floor")[0]
            if found:
                return samples, lead
        samples, _, _, lead = build(case, rng)
    raise SystemExit(f"{name}: no draw confirmed without the {test} test")


def level_ratio(metric, peak, bw, mask, power):
    """q[p] 2^(2 sh) N over 512 A P, at least 1 for the level test."""
    n_fft = model.MODES[bw][0]
    value = int(np.floor(metric[peak]))
    shift = max(0, value.bit_length() - model.SCALE_BITS)
    loud = (value >> shift) ** 2 * 4 ** shift * n_fft
    return loud / (model.LEVEL_SCALE * bin(mask).count("1") * power)


def dense_telling(case, samples, cfo_true):
    """Whether a PPDU on equal taps is confirmed and the floor rule or the ratio 3/4 would lose
    it, with the margins above."""
    name, bw, mask = case[0], case[1], case[2]
    n_fft = model.MODES[bw][0]
    det = model.detector(samples, mask, bw, THRESH, PLATEAU)
    if det is None:
        return False
    found = model.search(samples, mask, bw, det[0], WINDOW, det[1], det[2])
    if found is None:
        return False
    metric, peak = found[0], found[1]
    ratio = metric[peak + n_fft] / metric[peak]
    square, floor = model.square_and_floor(metric, peak, bw)
    floors = int(square[peak]) / max(floor, 1)
    if level_ratio(metric, peak, bw, mask, det[3]) < LEVEL_MARGIN:
        return False
    if floors < CLEAR_MARGIN * model.CLEAR_FLOORS:
        return False
    if name.startswith("band"):
        if not BAND_RATIO[0] <= ratio <= BAND_RATIO[1]:
            return False
    elif not (FLOOR_RULE_RATIO[0] <= ratio <= FLOOR_RULE_RATIO[1]
              and floors <= FLOOR_RULE_FLOORS * FLOOR_MARGIN):
        return False
    confirmed, _, cfo = model.fine_timing(samples, mask, bw, det[0], WINDOW, det[1], det[2], det[3])
    if not confirmed:
        return False
    return abs(model.signed32(cfo - cfo_true)) * model.FS[bw] / 2 ** 32 <= CFO_MARGIN_HZ


def dense_drawn(case, rng, built):
    """Draw the PPDU on equal taps again until it is confirmed where the floor rule or the
    ratio 3/4 would lose it."""
    for _ in range(DENSE_DRAWS):
        if dense_telling(case, built[0], built[2]):
            return built
        built = build(case, rng)
    raise SystemExit(f"{case[0]}: no draw is lost to the floor rule and confirmed")


def check_margin(samples, mask, bw, det_index):
    """Every sample of the run must clear the threshold well, or the exact index is luck."""
    n_fft = model.MODES[bw][0]
    lag = n_fft // 16
    log2_n = n_fft.bit_length() - 1
    corr_sum, power_sum = model.lag_sums(samples, mask, bw)
    run = slice(2 * lag - 1, det_index + 1)
    metric = np.abs(corr_sum[run]) * 65536 / power_sum[run]
    if det_index != 2 * lag - 1 + (PLATEAU << (log2_n - 7)) or metric.min() < EXACT_MARGIN * THRESH:
        raise SystemExit(f"restart case too close to the threshold: metric {metric.min() / 65536:.3f}")


def t0_budget(case, t0_true):
    """T0 range against the true first path: the window budget of a long case, and for every
    other case N/64 either way, as on a compact channel. Cases on equal taps outside the long
    set get none, and are checked against the golden T0 alone."""
    name, bw, taps = case[0], case[1], case[5]
    n_fft = model.MODES[bw][0]
    if name in BUDGET_CP:
        key = (bw, BUDGET_CP[name])
        spread = taps - 1 if isinstance(taps, EqualTaps) else max(delay for delay, _ in taps)
        return t0_true + spread - DELAY_LIMIT[key], t0_true + n_fft // 64 - DRIFT[key]
    if isinstance(taps, EqualTaps):
        return 0, -1
    return t0_true - n_fft // 64, t0_true + n_fft // 64


def golden_check(samples, case, det_index, coarse, run_end, power, t0):
    """The bit-level model's T0 against the top-level model's search and rule.

    rx.fine_timing runs on the same samples and detection with this model's references, which
    round the LTF's phases to 8 bits and turn them by a 14-bit step, and must give the same
    T0. With its own references, whose quadrants can differ on some taps, a different T0 is
    reported only.
    """
    name, bw, mask = case[0], case[1], case[2]
    num = air.NUMEROLOGY[BANDWIDTH[bw]]
    options = dict(rx.DEFAULT_OPTIONS, ant_mask=mask, ft_window=WINDOW)
    cfo = model.signed32(coarse) / 2 ** 32
    x = samples.T.astype(complex)
    references = [(model.ltf_reference(bw, coarse),
                   model.ltf_reference(bw, coarse, model.second_offset(bw)), cfo)]
    other = model.wrap_hypothesis(bw, coarse)
    if other is not None:
        references.append((other[1], other[2], cfo + model.signed32(other[0]) / 2 ** 32))
    own = rx.timing_references
    rx.timing_references = lambda *_: references
    try:
        timing = rx.fine_timing(x, num, options, det_index, cfo, run_end, float(power))
    finally:
        rx.timing_references = own
    if timing is None or timing[0] != t0:
        raise SystemExit(f"{name}: T0 {t0} here, {None if timing is None else timing[0]} by "
                         f"rx.fine_timing with the same references")
    timing = rx.fine_timing(x, num, options, det_index, cfo, run_end, float(power))
    if timing is None or timing[0] != t0:
        print(f"{name}: rx.fine_timing with its own references gives T0 "
              f"{None if timing is None else timing[0]}")


def write_samples(path, samples):
    lines = []
    for row in samples.astype(complex):
        word = 0
        for a in range(4):
            re = int(row[a].real) & 0xFFF
            im = int(row[a].imag) & 0xFFF
            word |= ((re << 12) | im) << (24 * a)
        lines.append(f"{word:024x}")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", choices=("all", "compact", "long"), default="all",
                        help="every case, all but the long channels judged by the window "
                             "budget, or those alone")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    if args.cases == "all":
        cases = CASES
    else:
        cases = [case for case in CASES if (case[0] in BUDGET_CP) == (args.cases == "long")]

    rows = []
    for index, case in enumerate(cases):
        name, bw, mask = case[0], case[1], case[2]
        samples, t0_true, cfo_true, lead = build(case, rng)
        if case[8] == "lone":
            samples, lead = confirmed_without(case, rng, samples, lead, "level", LONE_DRAWS)
        if case[8] == "tone":
            samples, lead = confirmed_without(case, rng, samples, lead, "floor", TONE_DRAWS)
        if isinstance(case[5], EqualTaps) and name not in BUDGET_CP:
            samples, t0_true, cfo_true, lead = dense_drawn(case, rng, (samples, t0_true, cfo_true,
                                                                        lead))
        write_samples(out / f"samples_{index}.hex", samples)
        first_cnt = case[7]
        n_fft = model.MODES[bw][0]

        armed = case[9]
        restart_at = 0
        if name in RESTART_PERIODS:
            restart_at = lead + RESTART_PERIODS[name] * n_fft // 16
        arm_at = lead + ARM_AT[name] if name in ARM_AT else 0
        after = samples[restart_at:]
        det = model.detector(after, mask, bw, THRESH, PLATEAU, arm_at) if armed else None
        det_ok = det is not None
        det_index, coarse, power = (det[0] + restart_at, det[1], det[3]) if det_ok else (0, 0, 0)
        run_end = det[2] + restart_at if det_ok and det[2] is not None else None
        exact = restart_at != 0
        if exact:
            check_margin(after, mask, bw, det_index - restart_at)
        found, t0, cfo = (False, None, None)
        if det_ok:
            found, t0, cfo = model.fine_timing(samples, mask, bw, det_index, WINDOW, coarse, run_end,
                                               power)
        # A lone STF must end as a false alarm, here by the level test, and a tone by the
        # floor test
        if case[8] in ("lone", "tone") and found:
            raise SystemExit(f"{name}: the model confirms a {case[8]}")
        equal_taps = isinstance(case[5], EqualTaps)
        flat = not equal_taps and len(case[5]) == 1
        t0_lo, t0_hi = t0_budget(case, t0_true) if case[8] == "ppdu" else (0, -1)
        if found:
            golden_check(samples, case, det_index, coarse, run_end, power, t0)
        # The detection must fall inside the STF, between its first 2 periods and its end
        stf_lo = lead + 2 * n_fft // 16
        stf_hi = lead + n_fft + n_fft // 16
        expect_det = armed and case[8] != "noise" and (arm_at == 0 or det_ok)
        truth = case[8] == "ppdu"
        row = [
            index, bw, mask, THRESH, PLATEAU, WINDOW, len(samples), first_cnt,
            int(expect_det), int(det_ok), det_index, coarse, int(found),
            t0 if found else 0, cfo if found else 0,
            t0_true if truth else 0, cfo_true if truth else 0,
            stf_lo, stf_hi, int(flat), armed, int(truth), restart_at, int(exact),
            run_end if run_end is not None else -1, arm_at, int(t0_hi >= t0_lo), t0_lo, t0_hi,
        ]
        # Coarse CFO and P of the samples around the golden detection, for a detection a
        # little off
        corr_sum, power_sum = model.lag_sums(after, mask, bw)
        near = range(det_index - restart_at - DET_SLACK, det_index - restart_at + DET_SLACK + 1)
        row += [model.coarse_cfo(corr_sum, bw, k) for k in near]
        row += [int(power_sum[k]) for k in near]
        rows.append(" ".join(str(v) for v in row))
        summary = f"{name}: det={det_index if det_ok else None} found={found}"
        if found and truth:
            t0_err = t0 - t0_true
            cfo_err = model.signed32(cfo - cfo_true) * model.FS[bw] / 2 ** 32
            summary += f" t0_err={t0_err} cfo_err={cfo_err:.0f} Hz"
            if t0_hi >= t0_lo:
                inside = "inside" if t0_lo <= t0 <= t0_hi else "OUTSIDE"
                summary += f" budget=[{t0_lo - t0_true}, {t0_hi - t0_true}] {inside}"
        if (found and equal_taps) or (det_ok and case[8] == "tone"):
            metric, peak = model.search(samples, mask, bw, det_index, WINDOW, coarse, run_end)[:2]
            square, floor = model.square_and_floor(metric, peak, bw)
            summary += (f" ratio={metric[peak + n_fft] / metric[peak]:.2f}"
                        f" floors={int(square[peak]) / max(floor, 1):.1f}"
                        f" level={level_ratio(metric, peak, bw, mask, power):.1f}")
        print(summary)
    (out / "cases.txt").write_text(f"{len(rows)}\n" + "\n".join(rows) + "\n")


if __name__ == "__main__":
    main()

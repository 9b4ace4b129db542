#!/usr/bin/env python3
"""Metric playback and expected verdicts for the fine-timing testbench."""
import argparse
import os
import sys
from dataclasses import dataclass
from math import gcd, isqrt

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
from dv.model import air, rx  # noqa: E402

BW_CODE = {80: 0, 160: 1, 320: 2}
WINDOW = 77
METRIC_MAX = 2**23 - 1
NCO = 2**32
# Labels played before the detection, and after the last one the verdict may need
LEAD = 64
TAIL = 64
# Live samples per 9 cycles, 9 being one a cycle
FULL_RATE = 9
# Detector power P of the hand-placed cases, low enough that their peaks pass the level test
QUIET_POWER = 1_000_000
# Fix-up labels of a floor case, whose squares make up the floor sum exactly
FIXUP_LABELS = 4
# Random cases whose P lies above the level of their peak
FAINT_SHARE = 0.15
# Peak labels after the detection whose second label lies past the recommended window
ONE_COPY_AHEAD = {80: 200, 160: 300, 320: 600}
# Floor Fm of the lesser metric in the gating cases, above the clip of a peak of 20,000
GATE_FLOOR = 14_000_000


@dataclass
class Case:
    name: str
    bw: int
    coarse: int                # coarse CFO in NCO steps, signed
    base: int                  # count of label 0
    window: int = WINDOW
    ant_mask: int = 0xF
    run_end: int = -1          # label of the first sample after the detecting run, or -1
    rate: int = FULL_RATE
    second_det: int = 0        # a further detection while the search is busy
    power: int = QUIET_POWER   # the detector's P on the detecting sample
    metric: np.ndarray = None  # (2, labels) metrics of the coarse and the other hypothesis
    # (2, labels) second metrics, labelled like the primary, so that the one of label s is
    # played with the primary of label s + N/8
    metric2: np.ndarray = None
    sign: np.ndarray = None    # (2, labels) 1 where the correlations are negated

    @property
    def num(self):
        return air.NUMEROLOGY[self.bw]

    @property
    def antennas(self):
        return bin(self.ant_mask).count("1")

    @property
    def det(self):
        return LEAD

    @property
    def window_end(self):
        return self.det + self.window * self.num.n_fft // 64

    @property
    def lag(self):
        return rx.ref2_offset(self.num)

    @property
    def bound(self):
        """Last label that any verdict of this window can wait for: the one played with the
        second metric of the last label of the latest start's energy window."""
        return self.window_end - 1 + last_offset(self.num)

    @property
    def length(self):
        return self.bound + 1 + TAIL


def last_offset(num):
    """Labels from the peak to the one played with the last second metric of its rule, the
    last label of the energy span and the M/2 - 1 after it that its dense run reads."""
    n_fft = num.n_fft
    return (n_fft + n_fft // 16 + rx.FT_ENERGY_WINDOW[num.bw_mhz] - 1 + n_fft // 128 - 1
            + rx.ref2_offset(num))


def run_labels(bw):
    """M, the labels of a dense run."""
    return air.NUMEROLOGY[bw].n_fft // 64


def gate(bw, floor, antennas=4):
    """The least G that keeps a label: 32 G >= D(A) M Fm, rounded up."""
    return -(-rx.FT_DENSE_NUM[antennas] * run_labels(bw) * floor // rx.FT_DENSE_DEN)


def choice_ratio(bw):
    """k of the choice: a later start holding A wins over an earlier one holding A + B
    exactly while A >= k B (31 at 80 and 160 MHz, 15 at 320 MHz)."""
    num, den = rx.FT_CHOICE[bw]
    return num // (den - num)


def alt_enabled(case):
    return abs(case.coarse / NCO) * case.num.n_fft > rx.FT_SAFE_TONES


def expected(case):
    """Verdict by the model's rule on the played metrics: (found, T0, CFO, peak, hypothesis)."""
    n_fft = case.num.n_fft
    coarse = case.coarse / NCO
    first = case.det
    window_end = case.window_end
    if case.run_end >= 0 and case.run_end + 3 * n_fft // 32 < window_end:
        first = case.run_end + 3 * n_fft // 32

    # Peak of each hypothesis, the larger one followed (the coarse one on a tie)
    hypotheses = [(0, coarse)]
    if alt_enabled(case):
        sign = -1 if coarse > 0 else 1
        hypotheses.append((1, coarse + sign * 16.0 / n_fft))
    best = None
    for hyp, cfo in hypotheses:
        metric = case.metric[hyp].astype(float)
        peak = first + int(np.argmax(metric[first:window_end]))
        if best is None or metric[peak] > best["metric"][best["peak"]]:
            best = {"hyp": hyp, "metric": metric, "peak": peak, "cfo": cfo}
    metric, peak, hyp = best["metric"], best["peak"], best["hyp"]
    metric2 = case.metric2[hyp].astype(float)
    if metric[peak] <= 0.0:
        return 0, 0, 0, peak, hyp

    # Confirmation by the second copy, the STF's level and the floor
    second = metric[peak + n_fft]
    if not 0.5 * metric[peak] <= second <= 2.0 * metric[peak]:
        return 0, 0, 0, peak, hyp
    if not rx.peak_loud(metric, peak, case.num, case.antennas, case.power):
        return 0, 0, 0, peak, hyp
    if not rx.peak_clear(metric, peak, case.num):
        return 0, 0, 0, peak, hyp
    t0 = rx.earliest_path(metric, metric2, peak, case.num, case.antennas)

    # Fine CFO from correlations of equal size and a sign each, as the model resolves it
    z = complex((-1) ** int(case.sign[hyp][peak + n_fft] ^ case.sign[hyp][peak]))
    fine = np.angle(z) / (2.0 * np.pi * n_fft)
    tone = 1.0 / n_fft
    offset = (fine - best["cfo"] + tone / 2.0) % tone - tone / 2.0
    cfo = int(round((best["cfo"] + offset) * NCO)) % NCO
    return 1, (case.base + t0) % NCO, cfo, peak, hyp


def late_record(case):
    """Whether the choice changes after the label p + N of an earlier choice, inside the window.

    The search must then drop what it held for the earlier choice, as the
    model's peak of the whole window does.
    """
    n_fft = case.num.n_fft
    first = case.det
    if case.run_end >= 0 and case.run_end + 3 * n_fft // 32 < case.window_end:
        first = case.run_end + 3 * n_fft // 32
    hyps = 2 if alt_enabled(case) else 1
    record = [(-1, -1)] * hyps
    choices = []
    for label in range(first, case.window_end):
        for hyp in range(hyps):
            if case.metric[hyp][label] > record[hyp][0]:
                record[hyp] = (case.metric[hyp][label], label)
        hyp = 1 if hyps == 2 and record[1][0] > record[0][0] else 0
        choices.append((label, hyp, record[hyp][1]))
    final = choices[-1][1:]
    return any(label == peak + n_fft and (hyp, peak) != final for label, hyp, peak in choices)


def put(case, hyp, label, value, second=None):
    """A label of one hypothesis, in the primary metric and, unless given apart, in the same
    size in the second."""
    case.metric[hyp][label] = value
    case.metric2[hyp][label] = value if second is None else second


def tones(bw, value):
    return int(round(value * NCO / air.NUMEROLOGY[bw].n_fft))


def background(rng, case, low, high):
    """Both metrics of both hypotheses at a noise level, every label, with random correlation
    signs."""
    case.metric = rng.integers(low, high + 1, size=(2, case.length)).astype(np.int64)
    case.metric2 = rng.integers(low, high + 1, size=(2, case.length)).astype(np.int64)
    case.sign = rng.integers(0, 2, size=(2, case.length)).astype(np.int64)
    return case


def played_second(case, hyp):
    """The second metric as the stand-in plays it, by the label of the primary beside it."""
    played = np.zeros(case.length, dtype=np.int64)
    played[case.lag:] = case.metric2[hyp][:case.length - case.lag]
    return played


def noise_metric(rng, count, antennas=4, rms=200.0):
    """Metric of noise alone: the sum over antennas of the magnitudes of complex Gaussian
    correlations, independent from label to label."""
    parts = rng.standard_normal((2, antennas, count)) * rms / np.sqrt(2)
    return np.floor(np.sum(np.hypot(parts[0], parts[1]), axis=0)).astype(np.int64)


def noise_power(case, rms=200.0):
    """P of noise whose correlations have the given rms on every active antenna. The mean
    square of a correlation is 32 times the mean sample power (specification, symbol timing)."""
    return int(case.antennas * case.num.n_fft // 16 * rms**2 / 32)


def noise_confirmed_by_ratio(rng, case, draws=500):
    """Fill the coarse hypothesis with noise until its window peak passes the ratio band."""
    n_fft = case.num.n_fft
    for _ in range(draws):
        case.metric[0][case.det:] = noise_metric(rng, case.length - case.det)
        case.metric2[0][case.det:] = noise_metric(rng, case.length - case.det)
        peak = case.det + int(np.argmax(case.metric[0][case.det:case.window_end]))
        second = case.metric[0][peak + n_fft]
        if 2 * second >= case.metric[0][peak] and second <= 2 * case.metric[0][peak]:
            return case
    raise SystemExit(f"{case.name}: no draw passed the ratio band")


def level_power(bw, mask, value):
    """P that puts a peak of this metric exactly on the level test: q[p] 2^(2 sh) N = 512 A P."""
    n_fft = air.NUMEROLOGY[bw].n_fft
    shift = max(0, value.bit_length() - 16)
    loud = (value >> shift) ** 2 * 4**shift * n_fft
    scale = rx.FT_LEVEL_SCALE * bin(mask).count("1")
    if loud % scale:
        raise SystemExit(f"level case of {value} at {bw} MHz is not exact")
    return loud // scale


def named_cases(rng):
    """Hand-placed metrics, at 80 MHz unless named otherwise: the window is labels 64 to 679,
    N is 512."""
    cases = []
    base = 1_000_000
    peak = 20_000
    near_wrap = tones(80, 7.9)

    def new(name, **options):
        nonlocal base
        bw = options.pop("bw", 80)
        case = Case(name=name, bw=bw, coarse=options.pop("coarse", near_wrap), base=base, **options)
        base += 20_000
        background(rng, case, 40, 120)
        # Labels ahead of the window carry more than any peak and must not count
        case.metric[:, :case.det] = 3 * peak
        case.metric2[:, :case.det] = 3 * peak
        cases.append(case)
        return case

    # The other hypothesis sets its record exactly on p + N and the choice stays
    case = new("other_record_on_second")
    put(case, 0, 114, peak)
    put(case, 0, 114 + 512, peak * 9 // 10)
    put(case, 1, 114 + 512, peak // 2)

    # The same with the smallest record the other hypothesis can set there
    case = new("other_record_by_one")
    case.metric[1][case.det:case.window_end] = 100
    put(case, 0, 130, peak)
    put(case, 0, 130 + 512, peak)
    put(case, 1, 130 + 512, 101)

    # The other hypothesis takes the choice over on p + N, and confirms
    case = new("other_takes_over")
    put(case, 0, 100, peak)
    put(case, 0, 100 + 512, peak)
    put(case, 1, 97 + 512, peak // 2)
    put(case, 1, 100 + 512, peak * 6 // 5)
    put(case, 1, 97 + 1024, peak // 2)
    put(case, 1, 100 + 1024, peak * 11 // 10)

    # As above, but the new choice has no second peak
    case = new("other_takes_over_unconfirmed")
    put(case, 0, 100, peak)
    put(case, 0, 100 + 512, peak)
    put(case, 1, 100 + 512, peak * 6 // 5)

    # The followed hypothesis sets a record on p + N, so the peak moves
    case = new("own_record_on_second")
    put(case, 0, 90, peak)
    put(case, 0, 90 + 512, peak * 6 // 5)
    put(case, 0, 90 + 1024, peak * 11 // 10)
    put(case, 1, 300, peak // 3)

    # As above, without a peak 2N later: p + N alone would have confirmed
    case = new("own_record_unconfirmed")
    put(case, 0, 90, peak)
    put(case, 0, 90 + 512, peak * 6 // 5)

    # An equal metric on p + N is no record and confirms p
    case = new("own_tie_on_second")
    put(case, 0, 120, peak)
    put(case, 0, 120 + 512, peak)

    # Plain peak with p + N past the window, one hypothesis only, and a
    # second detection while busy that must be ignored
    case = new("plain", coarse=tones(80, 3.3), second_det=1)
    for offset, share in ((-4, 0.45), (0, 1.0), (5, 0.3)):
        put(case, 0, 400 + offset, int(peak * share))
        put(case, 0, 400 + 512 + offset, int(peak * share * 0.95))

    # Plain peak near the wrap, the other hypothesis strong but smaller
    case = new("plain_near_wrap", coarse=tones(80, -7.7))
    put(case, 0, 350, peak)
    put(case, 0, 350 + 512, peak * 21 // 20)
    put(case, 1, 360, peak * 9 // 10)
    put(case, 1, 360 + 512, peak * 9 // 10)

    # Equal peaks of the two hypotheses: the coarse one is followed
    for name, alt_label in (("tie_other_first", 250), ("tie_other_last", 450)):
        case = new(name)
        put(case, 1, alt_label, peak)
        put(case, 0, 350, peak)
        put(case, 0, 350 + 512, peak)

    # Ratio band: m[p] / 2 (rounded up) and 2 m[p] are in, one step beyond is out
    for name, first, second in (("ratio_low_in", 12_000, 6000), ("ratio_low_out", 12_000, 5999),
                                ("ratio_low_odd_in", 12_001, 6001),
                                ("ratio_low_odd_out", 12_001, 6000),
                                ("ratio_high_in", 12_000, 24_000),
                                ("ratio_high_out", 12_000, 24_001)):
        case = new(name)
        put(case, 0, 300, first)
        put(case, 0, 300 + 512, second)

    # Level test: the peak exactly on it, one below it, and P one above it, at several
    # sizes, shifts and antenna counts. The last three put P at 2^32, the largest the detector
    # can give, and one above it.
    for bw, mask, value, label in ((80, 0xF, 30_000, 300), (80, 0xB, 90_000, 300),
                                   (160, 0x5, 40_000, 600), (320, 0x1, 12_000, 1000),
                                   (320, 0xF, 65_536, 1000)):
        power = level_power(bw, mask, value)
        n_fft = air.NUMEROLOGY[bw].n_fft
        for suffix, peak_value, case_power in (("at", value, power),
                                               ("metric_below", value - 1, power),
                                               ("power_above", value, power + 1)):
            shift = max(0, value.bit_length() - 16)
            case = new(f"level{bw}_a{bin(mask).count('1')}_sh{shift}_{suffix}", bw=bw,
                       coarse=tones(bw, 3.3), ant_mask=mask, power=case_power)
            put(case, 0, label, peak_value)
            put(case, 0, label + n_fft, peak_value)

    # Noise alone on four antennas, drawn until the ratio band alone would confirm it, with P
    # of the same noise and with P of an STF 20 dB above it
    for name, gain in (("noise_only", 1), ("noise_after_stf", 100)):
        case = new(name, coarse=tones(80, 3.3))
        noise_confirmed_by_ratio(rng, case)
        case.power = gain * noise_power(case)

    # Nothing in the window
    case = new("no_peak")
    case.metric[:, case.det:] = 0
    case.metric2[:, case.det:] = 0

    # The run end moves the window start past a stronger early peak
    case = new("run_end_restart", run_end=200)
    put(case, 0, 220, peak * 2)
    put(case, 0, 220 + 512, peak * 2)
    put(case, 0, 300, peak)
    put(case, 0, 300 + 512, peak)
    return cases


def squares_summing_to(total, count):
    """count values whose squares add up to total exactly. All but FIXUP_LABELS of them lie
    within one of the root of the mean square, and the last four make up the remainder, as
    every integer is a sum of four squares."""
    bulk = count - FIXUP_LABELS
    low = isqrt(total // bulk)
    rest = total - bulk * low**2
    higher = rest // (2 * low + 1)
    rest -= higher * (2 * low + 1)
    values = [low + 1] * higher + [low] * (bulk - higher)
    for a in range(isqrt(rest), -1, -1):
        for b in range(min(a, isqrt(rest - a * a)), -1, -1):
            left = rest - a * a - b * b
            for c in range(min(b, isqrt(left)), -1, -1):
                d = isqrt(left - c * c)
                if d <= c and c * c + d * d == left:
                    return values + [a, b, c, d]
    raise SystemExit(f"no four squares add up to {rest}")


def floor_cases(rng):
    """Peaks exactly on the floor test and one step off it, and flat metrics.

    Each peak has its second label N later, past the window, and passes the
    level test by far. The second metric keeps the background on the floor
    span, so the floor of the lesser metric lies far below the primary's F. The N/2 labels from p + N/4 carry a floor sum S with
    F = floor(S / (N/2)) = q[p] / 2, and the largest such S, so one more in
    S or one less in m[p] fails the test. With sh > 0 the floor labels carry
    random bits below the scale.
    """
    cases = []
    base = 2_500_000

    def new(name, **options):
        nonlocal base
        bw = options.pop("bw", 80)
        case = Case(name=name, bw=bw, coarse=tones(bw, 3.3), base=base, **options)
        base += 20_000
        background(rng, case, 40, 120)
        cases.append(case)
        return case

    for bw, mask, value, label in ((80, 0xF, 20_000, 300), (160, 0x5, 200_000, 600),
                                   (320, 0x1, 3_000, 1000), (320, 0xF, 120_000, 1000)):
        n_fft = air.NUMEROLOGY[bw].n_fft
        shift = max(0, value.bit_length() - 16)
        scaled = value >> shift
        if scaled % 2 or scaled << shift != value:
            raise SystemExit(f"floor case of {value} is not exact")
        half = n_fft // 2
        exact = scaled**2 // 2 * half + half - 1
        for suffix, peak_value, total in (("at", value, exact),
                                          ("sum_above", value, exact + 1),
                                          ("metric_below", value - 1, exact)):
            case = new(f"floor{bw}_a{bin(mask).count('1')}_sh{shift}_{suffix}", bw=bw,
                       ant_mask=mask)
            floor_labels = label + n_fft // 4 + np.arange(half)
            values = np.array(squares_summing_to(total, half), dtype=np.int64)
            case.metric[0][floor_labels] = rng.permutation(values) << shift
            case.metric[0][floor_labels] += rng.integers(0, 1 << shift, size=half)
            put(case, 0, label, peak_value)
            put(case, 0, label + n_fft, value)

    # A flat metric, as a continuous tone gives: every label near the same value, so the
    # ratio band and the level test pass any peak, and the floor test none
    for bw, mask, level in ((80, 0xF, 20_000), (320, 0x9, 100_000)):
        case = new(f"flat{bw}_a{bin(mask).count('1')}", bw=bw, ant_mask=mask)
        flat = rng.integers(0, level // 50, size=case.length - case.det)
        case.metric[0][case.det:] = level + flat
        case.metric2[0][case.det:] = level + rng.permutation(flat)
    return cases


def tie_values(bw, short, floor_clip):
    """Sizes that put a case exactly on the choice of its bandwidth, or short of it.

    The peak m[p] = V gives q[p] = V^2, the second copy of the peak V2 and an
    earlier path u, both in the two metrics, so that with the clip c and the
    choice's k, V2^2 - c = k (u^2 - c) - short. The clip is floor(V^2 / 16), or
    with floor_clip an even value above it (up to twice), which the case's floor
    then gives as 2 Fm. An even clip leaves k u^2 - V2^2 - short a multiple of 4
    only for an even short, so that case is two short. The path keeps twice what
    its dense run needs, so that the gating does not decide. Returns
    (V, V2, u, c).
    """
    ratio = choice_ratio(bw)
    for value in range(12_000, 40_000):
        peak_clip = value * value // rx.FT_CLIP_PEAK
        for second in range(value // 2 + 1, 2 * value):
            if floor_clip:
                low = isqrt((second * second + (ratio - 1) * peak_clip) // ratio)
                for path in range(low, low + 64):
                    excess = ratio * path * path - second * second - short
                    clip = excess // (ratio - 1)
                    if (excess % (ratio - 1) == 0 and clip % 2 == 0
                            and peak_clip < clip <= 2 * peak_clip
                            and path * path - clip >= 2 * gate(bw, clip // 2)):
                        return value, second, path, clip
            else:
                total = second * second + (ratio - 1) * peak_clip + short
                path = isqrt(total // ratio)
                floor = (peak_clip - 1) // 2
                if (ratio * path * path == total
                        and path * path - peak_clip >= 2 * gate(bw, floor)):
                    return value, second, path, peak_clip
    raise SystemExit(f"no sizes on the choice at {bw} MHz")


def rule_cases(rng):
    """Edges of the T0 rule: a peak on a sidelobe ahead of the channel, a path W - 1 labels
    before the peak, the clip and the choice of each bandwidth on their exact edges, labels
    where one metric is smaller than the other, and the second metric of each hypothesis.

    Each case names the T0 that it is built for, as an offset from the peak, and the model
    must give it.
    """
    cases = []
    base = 3_500_000
    peak = 20_000

    def new(name, want, bw=80, coarse=None):
        nonlocal base
        case = Case(name=name, bw=bw, coarse=tones(bw, 3.3) if coarse is None else coarse,
                    base=base)
        base += 40_000
        background(rng, case, 40, 120)
        case.want = want
        cases.append(case)
        return case

    def both_copies(case, hyp, label, value, second=None):
        n_fft = case.num.n_fft
        put(case, hyp, label, value, second)
        put(case, hyp, label + n_fft, value * 19 // 20, None if second is None else second * 19 // 20)

    # The peak on a sidelobe of the primary reference, which the second does not see,
    # ahead of the paths. T0 may lie up to N/16 after the peak, and no further.
    for bw, offset, delays in ((80, 150, (0, 17, 50)), (320, 400, (0, 100, 300))):
        n_fft = air.NUMEROLOGY[bw].n_fft
        for suffix, ahead in (("at", n_fft // 16), ("beyond", n_fft // 16 + 8)):
            case = new(f"sidelobe_ahead{bw}_{suffix}", n_fft // 16, bw=bw)
            label = case.det + offset
            put(case, 0, label, peak, 100)
            put(case, 0, label + n_fft, peak, 100)
            for delay, share in zip(delays, (0.7, 0.9, 0.5)):
                both_copies(case, 0, label + ahead + delay, int(peak * share))

    # A path W - 1 labels before the peak is held by the earliest start, one W before is not
    for bw, offset in ((80, 250), (320, 700)):
        width = rx.FT_ENERGY_WINDOW[bw]
        for suffix, early, want in (("w_minus_1", width - 1, 1 - width), ("w", width, 0)):
            case = new(f"path_{suffix}_before{bw}", want, bw=bw)
            label = case.det + offset
            both_copies(case, 0, label - early, peak // 2)
            both_copies(case, 0, label, peak)

    # The choice on its edge and short of it: 31/32 at 80 MHz with the clip of the peak a step
    # above twice the floor and with twice the floor a step above the clip of the peak, and at
    # 160 MHz, and 15/16 at 320 MHz
    gap = 60
    for bw, suffix, short, floor_clip in ((80, "peak_clip_tie", 0, False),
                                          (80, "peak_clip_short", 1, False),
                                          (80, "floor_clip_tie", 0, True),
                                          (80, "floor_clip_short", 2, True),
                                          (160, "tie", 0, False), (160, "short", 1, False),
                                          (320, "tie", 0, False), (320, "short", 1, False)):
        value, second, path, clip = tie_values(bw, short, floor_clip)
        name = f"choice_{suffix}" if bw == 80 else f"choice{bw}_{suffix}"
        case = new(name, -gap if short else 0, bw=bw)
        n_fft = case.num.n_fft
        label = case.det + ONE_COPY_AHEAD[bw]
        put(case, 0, label, value)
        put(case, 0, label + n_fft, second)
        put(case, 0, label + n_fft - gap, path)
        half = n_fft // 2
        floor = clip // 2 if floor_clip else (value * value // rx.FT_CLIP_PEAK - 1) // 2
        values = rng.permutation(squares_summing_to(floor * half + half - 1, half))
        floor_labels = label + n_fft // 4 + np.arange(half)
        case.metric[0][floor_labels] = values
        case.metric2[0][floor_labels] = values

    # An early path of 1/23 of the later energy: 31/32 keeps it at 80 and 160 MHz, and 15/16
    # at 320 MHz does not
    for bw in (80, 160, 320):
        case = new(f"choice_between{bw}", 0 if choice_ratio(bw) < 23 else -gap, bw=bw)
        n_fft = case.num.n_fft
        label = case.det + ONE_COPY_AHEAD[bw]
        value, second = 20_000, 19_000
        clip = value * value // rx.FT_CLIP_PEAK
        put(case, 0, label, value)
        put(case, 0, label + n_fft, second)
        put(case, 0, label + n_fft - gap, isqrt(clip + (second * second - clip) // 23))

    # One metric smaller than the other: sidelobes of one reference cut by the other, early
    # paths that the smaller metric keeps below or lifts above 1/15 of the peak, and the
    # clip from the lesser metric at the peak
    for name, delay, first, second, want in (
            ("second_cuts_sidelobe", 70, 0.6, None, 0),
            ("primary_cuts_sidelobe", 40, None, 0.6, 0),
            ("second_smaller_on_path", 30, 0.5, 0.2, 0),
            ("primary_smaller_on_path", 30, 0.2, 0.5, 0),
            ("second_smaller_counts", 30, 0.6, 0.35, -30)):
        case = new(name, want)
        label = case.det + 200
        both_copies(case, 0, label, peak)
        low = 100
        both_copies(case, 0, label - delay, low if first is None else int(peak * first),
                    low if second is None else int(peak * second))
    case = new("second_smaller_at_peak", -20)
    label = case.det + 200
    put(case, 0, label, peak, peak // 2)
    put(case, 0, label + 512, peak)
    put(case, 0, label + 512 - 20, peak * 28 // 100)

    # The clip takes the floor of the lesser metric, here far below the primary's F, which
    # would hide the early path
    case = new("floor_of_lesser", -60)
    label = case.det + 200
    both_copies(case, 0, label, peak)
    both_copies(case, 0, label - 60, peak * 34 // 100)
    floor_labels = label + 128 + np.arange(256)
    case.metric[0][floor_labels] = 3873 + rng.integers(0, 40, size=256)

    # Labels beyond 16 bits after the shift saturate, and a peak of 19 bits shifts by 3 with
    # random bits below the scale
    case = new("saturated", -40)
    label = case.det + 200
    put(case, 0, label, 65_535)
    put(case, 0, label + 512, 65_000, 66_000)
    put(case, 0, label + 512 - 40, 70_000, 68_000)
    case = new("shifted", -30)
    label = case.det + 200
    wide = 300_000
    both_copies(case, 0, label, wide, wide + int(rng.integers(0, 8)))
    both_copies(case, 0, label - 30, wide // 2 + int(rng.integers(0, 8)),
                wide * 2 // 5 + int(rng.integers(0, 8)))

    # Near the wrap, an early path in both metrics of the followed hypothesis only, and an
    # earlier one in its primary and in the second metric of the other hypothesis
    near_wrap = tones(80, 7.9)
    for follow in (0, 1):
        case = new(f"second_of_hypothesis{follow}", -50, coarse=near_wrap)
        label = case.det + 200
        both_copies(case, follow, label, peak * 6 // 5)
        both_copies(case, follow, label - 50, peak // 2)
        both_copies(case, 1 - follow, label, peak)
        put(case, follow, label + 512 - 90, peak // 2, 100)
        put(case, 1 - follow, label + 512 - 90, 100, peak)
    return cases


def exact_run(bw, count, antennas=4):
    """A floor Fm and the metrics of count labels whose clipped squares at the clip 2 Fm sum
    to the gate exactly, 32 G = D(A) M Fm. The squares sum to Fm (64 count + D M) / 32, so
    each metric is a multiple of that factor over its common divisor with 32."""
    run = run_labels(bw)
    share = rx.FT_DENSE_NUM[antennas]
    factor = 64 * count + share * run
    unit = factor // gcd(32, factor)
    scale = 32 // gcd(32, factor)
    low = isqrt(GATE_FLOOR // (scale * unit * count))
    steps = [low + k for k in range(count)]
    floor = scale * unit * sum(step * step for step in steps)
    values = [unit * step for step in steps]
    clipped = [value * value - 2 * floor for value in values]
    if min(clipped) <= 0 or rx.FT_DENSE_DEN * sum(clipped) != share * run * floor:
        raise SystemExit(f"no exact run of {count} at {bw} MHz on {antennas} antennas")
    return floor, values


def gating_cases(rng):
    """Edges of the dense-run gating at every bandwidth, and of its share on each antenna
    count.

    The peak of 20,000 in both metrics has its second label past the window,
    and the lesser metric's floor Fm sits near GATE_FLOOR, so the clip is
    2 Fm. The primary's floor labels are half as large again, so a gate or a
    clip on its F instead of Fm would give another T0. On the second copy the
    label of the peak carries a clipped square A in the second metric, and the
    cases add early paths of clipped square B (the offsets below are from the
    peak's second label):
    * a lone label 60 labels early exactly on the gate, kept, and one metric
      step below it, dropped although it lies above the clip,
    * two labels M/2 - 1 apart that only together reach the gate, on it and
      one step below,
    * a label below the gate on the span's first label, kept by a path M/2
      labels before the span and dropped with that path M/2 + 1 before,
    * a label below the gate on the span's last label, kept by a path M/2 - 1
      labels after the span and dropped with it M/2 after. A strong path at
      N/16 makes the latest start win only with that label.
    These run on four antennas. The lone label and the pair, on the gate and
    one step below, also run at 80 and 320 MHz on one, two and three active
    antennas, whose gate takes another share of the floor.

    Each case names the T0 that it is built for, as an offset from the peak.
    """
    cases = []
    base = 5_000_000
    peak = 20_000

    def new(name, want, bw, floor, mask=0xF):
        nonlocal base
        case = Case(name=name, bw=bw, coarse=tones(bw, 3.3), base=base, ant_mask=mask)
        base += 40_000
        background(rng, case, 40, 120)
        case.want = want
        n_fft = case.num.n_fft
        label = case.det + ONE_COPY_AHEAD[bw]
        if 2 * floor <= peak * peak // rx.FT_CLIP_PEAK:
            raise SystemExit(f"{name}: the clip of the peak lies above 2 Fm")
        put(case, 0, label, peak)
        half = n_fft // 2
        values = rng.permutation(np.array(squares_summing_to(floor * half + half - 1, half),
                                          dtype=np.int64))
        floor_labels = label + n_fft // 4 + np.arange(half)
        case.metric[0][floor_labels] = values * 3 // 2
        case.metric2[0][floor_labels] = values
        cases.append(case)
        return case, label + n_fft

    def path(case, label, clipped, floor):
        """A label of both metrics whose clipped square is clipped or just below."""
        value = isqrt(2 * floor + int(clipped))
        if value * value <= 2 * floor:
            raise SystemExit(f"{case.name}: a path at or below the clip")
        put(case, 0, label, value)

    def second_peak(case, second, clipped, floor):
        """The peak's second label: the primary inside the ratio band, the second metric
        with the clipped square A."""
        put(case, 0, second, peak * 19 // 20, isqrt(2 * floor + int(clipped)))

    def lone_and_pair(bw, mask, prefix):
        """A lone label on the gate and one step below, and two labels that reach it
        together and one step below."""
        antennas = bin(mask).count("1")
        run = run_labels(bw)
        floor, (value,) = exact_run(bw, 1, antennas)
        least = gate(bw, floor, antennas)
        for suffix, step, want in (("at", 0, -60), ("below", 1, 0)):
            case, second = new(f"{prefix}_lone_{suffix}", want, bw, floor, mask)
            second_peak(case, second, 3 * least, floor)
            put(case, 0, second - 60, value - step)

        floor, (first_value, last_value) = exact_run(bw, 2, antennas)
        least = gate(bw, floor, antennas)
        for suffix, step, want in (("at", 0, -60), ("below", 1, 0)):
            case, second = new(f"{prefix}_run_{suffix}", want, bw, floor, mask)
            second_peak(case, second, 3 * least, floor)
            put(case, 0, second - 60, first_value)
            put(case, 0, second - 60 + run // 2 - 1, last_value - step)

    for bw in (80, 160, 320):
        n_fft = air.NUMEROLOGY[bw].n_fft
        width = rx.FT_ENERGY_WINDOW[bw]
        run = run_labels(bw)
        lone_and_pair(bw, 0xF, f"gate{bw}")

        # The span's first label, held up by a path M/2 labels before the span or not
        floor = exact_run(bw, 1)[0]
        least = gate(bw, floor)
        first = 1 - width
        for suffix, outside, want in (("in", run // 2, first), ("out", run // 2 + 1, 0)):
            case, second = new(f"gate{bw}_span_first_{suffix}", want, bw, floor)
            second_peak(case, second, 2 * least, floor)
            path(case, second + first, 0.6 * least, floor)
            path(case, second + first - outside, 0.6 * least, floor)

        # The span's last label, held up by a path M/2 - 1 labels after the span or not
        late = 25 if choice_ratio(bw) == 31 else 13
        last = n_fft // 16 + width - 1
        for suffix, outside, want in (("in", run // 2 - 1, n_fft // 16), ("out", run // 2, 0)):
            case, second = new(f"gate{bw}_span_last_{suffix}", want, bw, floor)
            second_peak(case, second, 1.2 * least, floor)
            path(case, second + n_fft // 16, late * least, floor)
            path(case, second + last, 0.6 * least, floor)
            path(case, second + last + outside, 0.6 * least, floor)

    # The gate's share on fewer antennas
    for bw in (80, 320):
        for mask in (0x4, 0x9, 0x7):
            lone_and_pair(bw, mask, f"gate{bw}_a{bin(mask).count('1')}")
    return cases


def late_cases(rng):
    """Second labels and energy windows inside the search window, at 80 MHz.

    With the reset window (labels 64 to 679) and N = 512, a peak before label
    168 has its second label inside the window. A window of 140 ends at label
    1183 and holds the whole energy span (the label p + 724 played with the
    last second metric of its rule) of a peak before label 460.
    """
    cases = []
    base = 2_000_000
    peak = 20_000

    def new(name, window=WINDOW):
        nonlocal base
        case = Case(name=name, bw=80, coarse=tones(80, 7.9), base=base, window=window)
        base += 20_000
        background(rng, case, 40, 120)
        cases.append(case)
        return case

    # A later record of either hypothesis replaces a choice whose second label has passed
    for name, second, late_hyp, late_second in (
            ("own_record_after_confirmation", peak, 0, peak * 7 // 5),
            ("own_record_after_failed_confirmation", peak // 2, 0, peak * 7 // 5),
            ("other_record_after_confirmation", peak, 1, peak * 7 // 5),
            ("other_record_after_confirmation_unconfirmed", peak, 1, 0)):
        case = new(name)
        put(case, 0, 84, peak)
        put(case, 0, 84 + 512, second)
        put(case, late_hyp, 650, peak * 3 // 2)
        if late_second:
            put(case, late_hyp, 650 + 512, late_second)

    # The window ends after the whole energy window, or inside it, or on the second label
    for name, label in (("window_ends_after_energy", 100), ("window_ends_in_energy", 160),
                        ("window_ends_on_second", 168), ("window_ends_before_second", 169)):
        case = new(name, window=140 if label == 100 else WINDOW)
        put(case, 0, label - 3, peak * 2 // 5)
        put(case, 0, label, peak)
        put(case, 0, label + 512 - 3, peak * 2 // 5)
        put(case, 0, label + 512, peak * 19 // 20)

    # A record close to the last label (808) of the earlier choice's energy
    # window, whose result leaves the energy pipe after the choice has moved.
    # The window of 140 holds that label.
    last = 84 + last_offset(air.NUMEROLOGY[80])
    for name, label in (("record_in_energy_window", last - 5), ("record_on_energy_last", last),
                        ("record_after_energy_last", last + 1),
                        ("record_soon_after_energy", last + 4)):
        case = new(name, window=140)
        put(case, 0, 81, peak * 2 // 5)
        put(case, 0, 84, peak)
        put(case, 0, 81 + 512, peak * 2 // 5)
        put(case, 0, 84 + 512, peak)
        put(case, 0, label, peak * 3 // 2)
        put(case, 0, label + 512, peak * 7 // 5)
    return cases


def random_case(rng, bw, index, base):
    """Two LTF copies of a few paths on one hypothesis, sidelobes on both, near the CFO wrap."""
    num = air.NUMEROLOGY[bw]
    n_fft = num.n_fft
    width = rx.FT_ENERGY_WINDOW[bw]
    while True:
        value = rng.uniform(7.2, 7.95) * rng.choice([-1, 1])
        other = value - 16 if value > 0 else value + 16
        # Keep both hypotheses clear of the half-tone edges of the CFO check
        if all(min(abs(x - round(x)), abs(abs(x - round(x)) - 0.5)) > 0.05 for x in (value, other)):
            break
    case = Case(name=f"random{bw}_{index}", bw=bw, coarse=tones(bw, value), base=base,
                window=int(rng.integers(76, 81)), ant_mask=int(rng.choice([0xF, 0x3, 0x9, 0x1])),
                rate=int(rng.choice([num.valid_per_9, FULL_RATE])))
    # A share of the cases gets a P above the level of its peak. The detector's P reaches 2^32
    # at most, so the peak of such a case stays below the level of 2^31.
    faint = rng.random() < FAINT_SHARE
    level_peak_max = isqrt(2**31 * rx.FT_LEVEL_SCALE * case.antennas // n_fft)
    peak = int(rng.integers(2**11, level_peak_max if faint else 2**22))
    background(rng, case, 0, max(1, peak // int(rng.integers(12, 40))))
    if rng.random() < 0.4:
        case.run_end = case.det + int(rng.integers(1, n_fft // 4))
    first = case.det
    if case.run_end >= 0:
        first = min(case.run_end + 3 * n_fft // 32, case.window_end - width)

    # Paths of the followed hypothesis, a third of them early enough that p + N
    # falls in the window, and some after a smaller peak whose p + N does
    follow = int(rng.integers(0, 2))
    decoy = -1
    draw = rng.random()
    if draw < 0.3 and case.window_end - n_fft - width - 1 > first:
        decoy = int(rng.integers(first, case.window_end - n_fft - width - 1))
        start = int(rng.integers(decoy + n_fft + 1, case.window_end - width))
    elif draw < 0.6 and case.window_end - n_fft - width > first:
        start = int(rng.integers(first, case.window_end - n_fft - width))
    else:
        start = int(rng.integers(first, case.window_end - width))
    paths = np.zeros(width)
    delays = np.sort(rng.choice(width - 1, size=int(rng.integers(1, 5)), replace=False))
    paths[delays] = rng.uniform(0.2, 1.0, size=delays.size)
    paths /= paths.max()
    ratio = rng.choice([rng.uniform(0.8, 1.25), rng.uniform(0.3, 0.49), rng.uniform(2.05, 2.6)],
                       p=[0.86, 0.07, 0.07])
    # The second reference sees the same paths a little larger or smaller on each label
    for copy, scale in ((0, 1.0), (1, ratio)):
        labels = start + copy * n_fft + np.arange(width)
        case.metric[follow][labels] = np.maximum(case.metric[follow][labels],
                                                 (peak * scale * paths).astype(np.int64))
        spread = rng.uniform(0.6, 1.4, size=width)
        case.metric2[follow][labels] = np.maximum(case.metric2[follow][labels],
                                                  (peak * scale * paths * spread).astype(np.int64))

    if decoy >= 0:
        level = peak * rng.uniform(0.4, 0.9)
        put(case, follow, decoy, int(level))
        put(case, follow, decoy + n_fft, int(level * rng.choice([rng.uniform(0.8, 1.25), 0.4])))

    # Sidelobes on the followed hypothesis, and strong ones on the other, each in one metric
    # of the two
    for hyp, level in ((follow, 0.3), (1 - follow, rng.choice([0.5, 0.9, 1.1], p=[0.45, 0.45, 0.1]))):
        for _ in range(int(rng.integers(4, 12))):
            label = int(rng.integers(case.det, case.window_end + last_offset(num)))
            metrics = case.metric if rng.random() < 0.5 else case.metric2
            metrics[hyp][label] = max(metrics[hyp][label], int(peak * level * rng.uniform(0.3, 1.0)))
    np.minimum(case.metric, METRIC_MAX, out=case.metric)
    np.minimum(case.metric2, METRIC_MAX, out=case.metric2)

    # P below the level of the followed peak, or above it for a faint one
    loud = peak**2 * n_fft / (rx.FT_LEVEL_SCALE * case.antennas)
    share = rng.uniform(1.05, 2.0) if faint else rng.uniform(0.2, 0.95)
    case.power = min(int(loud * share), 2**32)
    return case


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--draws", type=int, default=5, help="random cases per bandwidth")
    parser.add_argument("--late", action="store_true",
                        help="only the cases with a record after an earlier choice's p + N")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    if args.late:
        cases = late_cases(rng)
    else:
        cases = (named_cases(rng) + floor_cases(np.random.default_rng([args.seed, 1]))
                 + rule_cases(np.random.default_rng([args.seed, 2]))
                 + gating_cases(np.random.default_rng([args.seed, 3])))
        # The first draws cross the sign bit and the wrap of the sample count
        bases = [2**31 - 1500, 2**32 - 700] + [3_000_000 + 20_000 * k for k in range(3 * args.draws)]
        for index in range(args.draws):
            for bw in (80, 160, 320):
                cases.append(random_case(rng, bw, index, bases.pop(0)))

    case_lines = [str(len(cases))]
    metric_lines = []
    found = 0
    for case in cases:
        if not alt_enabled(case):
            case.metric[1] = 0
            case.metric2[1] = 0
        verdict, t0, cfo, peak, hyp = expected(case)
        found += verdict
        want = getattr(case, "want", None)
        if want is not None and (not verdict or t0 != (case.base + peak + want) % NCO):
            got = (t0 - case.base - peak) if verdict else None
            raise SystemExit(f"{case.name}: the model gives T0 at {got} from the peak, "
                             f"the case is built for {want}")
        run_end = (case.base + case.run_end) % NCO if case.run_end >= 0 else -1
        case_lines.append(
            f"{case.name} {BW_CODE[case.bw]} {case.ant_mask} {case.window} {case.base} "
            f"{case.det} {run_end} {case.coarse % NCO} {case.rate} {case.second_det} {case.length} "
            f"{case.bound} {verdict} {t0} {cfo} {peak} {hyp} {case.power}")
        second = [played_second(case, hyp) for hyp in (0, 1)]
        for label in range(case.length):
            signs = case.sign[0][label] | case.sign[1][label] << 1
            metric_lines.append(f"{(case.base + label) % NCO} {case.metric[0][label]} "
                                f"{case.metric[1][label]} {second[0][label]} {second[1][label]} "
                                f"{signs}")
    with open(os.path.join(args.out, "cases.txt"), "w") as handle:
        handle.write("\n".join(case_lines) + "\n")
    with open(os.path.join(args.out, "metrics.txt"), "w") as handle:
        handle.write(f"{len(metric_lines)}\n" + "\n".join(metric_lines) + "\n")
    late = sum(late_record(case) for case in cases)
    print(f"{len(cases)} cases, {found} confirmed, {late} with a record after an earlier p + N")


if __name__ == "__main__":
    main()

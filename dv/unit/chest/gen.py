#!/usr/bin/env python3
"""Channel estimator vectors: training symbols as the symbol buffer reads them, in ascending pairs
of adjacent tones, and a model of the estimator."""
import argparse
import os
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
from dv.model import air, rx  # noqa: E402

N_ANT = 4
NUMEROLOGY = {80: (512, 241), 160: (1024, 481), 320: (2048, 961)}
BW_CODE = {80: 0, 160: 1, 320: 2}
KIND_LTF1, KIND_LTF2, KIND_MLTF1, KIND_MID = 0, 1, 3, 8
HADAMARD = np.array([[1, 1, 1, 1], [1, -1, 1, -1], [1, 1, -1, -1], [1, -1, -1, 1]])
AMPLITUDE = 1500.0
ICFO_SPAN = 16
EPS_SCALE = {80: 8837381, 160: 2223068, 320: 557498}
Z_SHIFT = 10
Z_W = 20
EPS_W = 24
TURN = 65536
TOL_BASE = 4
N_MID = {1: 1, 2: 2, 3: 4, 4: 4}
# Share of a new channel in the channel of each midamble
MID_CHANGE = 0.6
# Records leave 34 cycles after their pair, so an abort before this pair of a
# group's last symbol leaves no record of the group
ABORT_SILENT_PAIRS = 30

# Noise scale 1 / (2 n_act n_occ) as (man, exp), man * 2^(-15 - exp), before the bandwidth
LTF_NOISE_SCALE = {1: (34953, 10), 2: (34953, 11), 3: (46603, 12), 4: (34953, 12)}


@dataclass
class Case:
    bw: int
    n_ss: int
    shift: int
    ppm: float
    cfo_hz: float
    snr_db: float
    seed: int
    thresh: int = 4000
    smooth_off: int = 0
    ant_mask: int = 0xF
    taps: str = "exponential"
    gaps: bool = False
    level: float = 1.0
    # Abort this many cycles after the last LTF2 pair, with the next PPDU's LTF1 right behind
    abort_after_ltf2: int = -1
    # Abort before a pair of a symbol after LTF2: (position from MLTF1 on, MID symbols
    # counted after MLTF4, pair), with the next PPDU's LTF1 right behind or not
    abort_at: tuple = None
    behind: bool = False
    # Midambles: CP as N / cp, period M, data symbols, and the midambles j sent
    cp: int = 16
    mid_period: int = 0
    n_sym: int = 0
    mids: tuple = ()


CASES = [
    Case(80, 4, 0, 20.0, 2000.0, 40.0, 1),
    Case(80, 2, 1, -20.0, -3000.0, 30.0, 2),
    Case(160, 1, -1, 10.0, 500.0, 35.0, 3, smooth_off=1),
    Case(320, 3, 0, -20.0, 1000.0, 40.0, 4),
    Case(80, 4, 0, 0.0, 0.0, 40.0, 5, thresh=400, taps="two_path"),
    Case(80, 4, 1, 15.0, -1500.0, 40.0, 6, ant_mask=0x7, gaps=True),
    Case(160, 4, -1, -20.0, 2500.0, 40.0, 7),
    Case(80, 2, 0, 10.0, 500.0, 40.0, 9, abort_at=(1, 50)),
    Case(80, 4, -1, 20.0, 1000.0, 40.0, 8, thresh=400, taps="two_path"),
    Case(160, 4, 1, 20.0, 1000.0, 40.0, 10, level=10.0),
    Case(320, 4, 0, -20.0, 1000.0, 40.0, 11, level=0.2),
    Case(320, 4, -1, 20.0, -2000.0, 40.0, 12, gaps=True),
    Case(320, 2, 1, -10.0, 1500.0, 35.0, 13, thresh=400, taps="two_path"),
    Case(80, 2, 1, 15.0, 1500.0, 40.0, 14, abort_after_ltf2=0),
    Case(80, 4, -1, -15.0, -1000.0, 35.0, 15),
    Case(80, 3, 0, 10.0, 800.0, 40.0, 16, abort_after_ltf2=150),
    Case(80, 4, 1, 20.0, 2000.0, 40.0, 17),
    Case(80, 1, 0, 20.0, 2000.0, 40.0, 18, mid_period=16, n_sym=40, mids=(1, 2)),
    Case(160, 2, -1, -20.0, -2500.0, 40.0, 19, cp=8, mid_period=32, n_sym=100, mids=(1, 3), gaps=True),
    Case(80, 3, 1, 15.0, 1500.0, 40.0, 20, cp=4, mid_period=16, n_sym=50, mids=(1,)),
    Case(80, 4, 0, -15.0, -1000.0, 40.0, 21, mid_period=16, n_sym=64, mids=(1, 2), abort_at=(8, 50),
         behind=True),
    Case(80, 2, 1, 10.0, 800.0, 40.0, 22, mid_period=16, n_sym=40, mids=(1, 2), abort_at=(7, 20),
         behind=True),
    Case(80, 4, -1, 20.0, -2000.0, 35.0, 23, mid_period=16, n_sym=30, mids=(1,)),
    Case(320, 4, 0, 20.0, 1500.0, 40.0, 24, cp=4, mid_period=16, n_sym=412, mids=(1, 25)),
    Case(80, 2, 0, -10.0, 500.0, 40.0, 25, abort_at=(0, 50), behind=True),
    Case(160, 1, 1, -20.0, 1000.0, 35.0, 26, mid_period=64, n_sym=200, mids=(1, 3)),
]


def s9_bits(count):
    state = 0x1FF
    out = np.empty(count, dtype=np.int64)
    for n in range(count):
        bit = ((state >> 8) ^ (state >> 4)) & 1
        out[n] = bit
        state = ((state << 1) | bit) & 0x1FF
    return out


def occupied(k_max):
    return np.concatenate([np.arange(-k_max, -1), np.arange(2, k_max + 1)])


def wrap(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def angle16(z):
    return wrap(int(np.round(np.angle(z) / (2 * np.pi) * TURN)), 16)


def mfloat(total, man_scale, exp_scale):
    if total == 0:
        return 0, 0
    lead = total.bit_length() - 1
    norm = total >> (lead - 15) if lead >= 15 else total << (15 - lead)
    product = norm * man_scale
    if product >> 31:
        exponent, man = lead - exp_scale + 1, product >> 20
    else:
        exponent, man = lead - exp_scale, product >> 19
    if exponent < -32:
        return 0, 0
    if exponent > 31:
        return 31, 4095
    return exponent, man


def mfloat_value(exponent, man):
    return man * 2.0 ** (exponent - 11)


def rotate_round(values, turns, limit):
    """CORDIC stand-in: rotate by turns and round to the integer grid."""
    rotated = values * np.exp(2j * np.pi * turns)
    re = np.clip(np.round(rotated.real), -limit, limit - 1)
    im = np.clip(np.round(rotated.imag), -limit, limit - 1)
    return re + 1j * im


def smooth(values, tones, k_max, enable, shift):
    """[1 2 1] / 4 inside each half band, then round half up by shift."""
    out = np.empty(values.shape, complex)
    edges = {-k_max, -2, 2, k_max}
    for i, k in enumerate(tones):
        if enable and k not in edges:
            total = values[..., i - 1] + 2 * values[..., i] + values[..., i + 1]
        else:
            total = 4 * values[..., i]
        re = np.floor((total.real + 2 ** (shift + 1)) / 2 ** (shift + 2))
        im = np.floor((total.imag + 2 ** (shift + 1)) / 2 ** (shift + 2))
        out[..., i] = np.clip(re, -32768, 32767) + 1j * np.clip(im, -32768, 32767)
    return out


def channel(case, rng, n_fft, k_max):
    """True H[rx][tx][k] on every tone -k_max - 32 .. k_max + 32, window backoff included."""
    if case.taps == "two_path":
        taps = np.zeros((N_ANT, N_ANT, 64), complex)
        gains = (rng.standard_normal((N_ANT, N_ANT, 2)) +
                 1j * rng.standard_normal((N_ANT, N_ANT, 2))) / 2.0
        taps[:, :, 0] = gains[:, :, 0]
        taps[:, :, 60] = gains[:, :, 1]
    else:
        power = 10.0 ** (-np.arange(16) / 10.0)
        power /= power.sum()
        taps = (rng.standard_normal((N_ANT, N_ANT, 16)) +
                1j * rng.standard_normal((N_ANT, N_ANT, 16))) * np.sqrt(power / 2.0)
    tones = np.arange(-k_max - 2 * ICFO_SPAN, k_max + 2 * ICFO_SPAN + 1)
    delay = np.arange(taps.shape[2]) + n_fft // 64
    steer = np.exp(-2j * np.pi * np.outer(delay, tones) / n_fft)
    return tones, taps @ steer


def quantize(values):
    re = np.clip(np.round(values.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(values.imag), -32768, 32767).astype(np.int64)
    return re + 1j * im


class Ppdu:
    """Training symbols of one PPDU and the model's view of them."""

    def __init__(self, case, ppdu):
        self.case = case
        self.ppdu = ppdu
        self.n_fft, self.k_max = NUMEROLOGY[case.bw]
        self.log2_n = int(np.log2(self.n_fft))
        self.tones = occupied(self.k_max)
        n_occ = len(self.tones)
        self.ltf = 1 - 2 * s9_bits(n_occ)
        rng = np.random.default_rng(case.seed)
        all_tones, h_true = channel(case, rng, self.n_fft, self.k_max)
        self.mask = np.array([(case.ant_mask >> a) & 1 for a in range(N_ANT)])
        self.n_act = int(self.mask.sum())
        self.omega = case.cfo_hz / (case.bw * 1e6)
        self.delta = case.ppm * 1e-6
        self.amplitude = AMPLITUDE * case.level
        self.noise_var = self.amplitude ** 2 * 10 ** (-case.snr_db / 10)
        sigma = np.sqrt(self.noise_var / 2)

        def phase(offset, tones):
            return np.exp(2j * np.pi * (self.omega * offset + self.delta * tones * offset / self.n_fft))

        def noise(count):
            return sigma * (rng.standard_normal((N_ANT, count)) + 1j * rng.standard_normal((N_ANT, count)))

        index = {k: i for i, k in enumerate(all_tones)}
        occ_index = np.array([index[k] for k in self.tones])
        h_occ = h_true[:, :, occ_index]

        # LTF1 over -k_max - 16 .. k_max + 16, signal moved by 16 shift tones
        self.ltf1_tones = np.arange(-self.k_max - ICFO_SPAN, self.k_max + ICFO_SPAN + 1)
        ltf1 = np.zeros((N_ANT, len(self.ltf1_tones)), complex)
        bins = self.tones + ICFO_SPAN * case.shift
        place = bins - self.ltf1_tones[0]
        ltf1[:, place] = self.amplitude * h_occ[:, 0, :] * self.ltf * phase(0, bins)
        self.y_ltf1 = quantize((ltf1 + noise(len(self.ltf1_tones))) * self.mask[:, None])

        # LTF2 and MLTF, read with the bin offset
        self.offsets = [self.n_fft] + [2 * self.n_fft + (m + 1) * 5 * self.n_fft // 4 + self.n_fft // 4
                                       for m in range(4)]
        self.y_ltf2 = quantize((self.amplitude * h_occ[:, 0, :] * self.ltf * phase(self.n_fft, self.tones)
                                + noise(n_occ)) * self.mask[:, None])
        self.y_mltf = []
        for m in range(4):
            tx = np.zeros((N_ANT, n_occ), complex)
            for i in range(case.n_ss):
                tx[i] = HADAMARD[i][m] * self.ltf
            rx = self.amplitude * np.einsum("rtk,tk->rk", h_occ, tx) * phase(self.offsets[m + 1], self.tones)
            self.y_mltf.append(quantize((rx + noise(n_occ)) * self.mask[:, None]))

        # Channel at the reference time, the LTF midpoint
        self.h_ref = self.amplitude * h_occ * phase(self.n_fft // 2, self.tones)[None, None, :]
        self.h_ref *= self.mask[:, None, None]

        # Midambles: MLTF symbols 0 .. n_mid - 1 again, over a channel that has moved
        self.n_mid = N_MID[case.n_ss]
        self.mids = []
        if case.mids:
            n_cp = self.n_fft // case.cp
            n_midambles = (case.n_sym - 1) // case.mid_period
            span = case.n_sym * (self.n_fft + n_cp) + n_midambles * self.n_mid * 5 * self.n_fft // 4
            assert span <= 512 * (self.n_fft + n_cp), f"PPDU {ppdu}: past the length limit"
        for j in case.mids:
            assert 1 <= j <= n_midambles, f"PPDU {ppdu}: no midamble {j}"
            _, h_new = channel(case, rng, self.n_fft, self.k_max)
            h_mid = np.sqrt(1 - MID_CHANGE ** 2) * h_occ + MID_CHANGE * h_new[:, :, occ_index]
            offsets = [2 * self.n_fft + 25 * self.n_fft // 4 + j * case.mid_period * (self.n_fft + n_cp)
                       + ((j - 1) * self.n_mid + m) * 5 * self.n_fft // 4 + self.n_fft // 4
                       for m in range(self.n_mid)]
            symbols = []
            for m, offset in enumerate(offsets):
                tx = np.zeros((N_ANT, n_occ), complex)
                for i in range(case.n_ss):
                    tx[i] = HADAMARD[i][m] * self.ltf
                rx = self.amplitude * np.einsum("rtk,tk->rk", h_mid, tx) * phase(offset, self.tones)
                symbols.append(quantize((rx + noise(n_occ)) * self.mask[:, None]))
            h_ref = self.amplitude * h_mid * phase(self.n_fft // 2, self.tones)[None, None, :]
            self.mids.append({"j": j, "offsets": offsets, "y": symbols,
                              "h_ref": h_ref * self.mask[:, None, None]})
        self.model()

    # Model of the estimator
    def icfo(self):
        y = self.y_ltf1
        tones = self.ltf1_tones
        k_max = self.k_max
        sign = {k: int(v) for k, v in zip(self.tones, self.ltf)}

        def weight(x):
            if x in sign and x + 1 in sign:
                return sign[x] * sign[x + 1]
            return 0

        pair = np.sum(y[:, :-1] * np.conj(y[:, 1:]), axis=0)
        power = np.sum(y.real.astype(np.int64) ** 2 + y.imag.astype(np.int64) ** 2, axis=0)
        corr, energy = [], []
        for shift in (-1, 0, 1):
            c_re, c_im = 0, 0
            for p in range(len(tones) - 1):
                w = weight(int(tones[p]) - ICFO_SPAN * shift)
                c_re += w * int(pair[p].real)
                c_im += w * int(pair[p].imag)
            occ = np.array([2 <= abs(int(k) - ICFO_SPAN * shift) <= k_max for k in tones])
            corr.append(complex(c_re, c_im))
            energy.append(int(np.sum(power[occ])))
        metric = [abs(int(c.real)) + abs(int(c.imag)) for c in corr]
        best = 1
        if metric[0] > metric[1] and metric[0] >= metric[2]:
            best = 0
        elif metric[2] > metric[1] and metric[2] > metric[0]:
            best = 2
        self.shift = best - 1
        c_best = corr[best]
        self.ramp = wrap(-angle16(c_best), 16)
        self.coherence = abs(c_best) / energy[best]
        self.smooth = (not self.case.smooth_off) and abs(c_best) * TURN >= (TURN - self.case.thresh) * energy[best]

    def ltf_stats(self, ramp):
        tones = self.tones
        y1 = self.y_ltf1[:, tones + ICFO_SPAN * self.shift - self.ltf1_tones[0]]
        y2 = self.y_ltf2
        z = np.sum(y2 * np.conj(y1), axis=0)
        half = 2 ** (Z_SHIFT - 1)
        z_re = np.clip(np.floor((z.real + half) / 2 ** Z_SHIFT), -2 ** (Z_W - 1), 2 ** (Z_W - 1) - 1)
        z_im = np.clip(np.floor((z.imag + half) / 2 ** Z_SHIFT), -2 ** (Z_W - 1), 2 ** (Z_W - 1) - 1)
        zs = z_re + 1j * z_im
        b = 0j
        mirror = 0j
        lower = {int(k): zs[i] for i, k in enumerate(tones) if k < 0}
        for i, k in enumerate(tones):
            if k > 0:
                mirror += zs[i] * lower[-int(k)]
                b += zs[i] * np.conj(lower[int(k) - self.k_max - 2])
        self.phase_angle = angle16(mirror) >> 1
        self.slope_angle = angle16(b)

        # Header pass, 2 H before the last rounding
        hsum = (y1 + y2) * self.ltf
        turns = np.array([wrap(-ramp * int(k), 16) for k in tones]) / TURN
        hrot = rotate_round(hsum, turns, 2 ** 17)
        return smooth(hrot, tones, self.k_max, self.smooth, 1)

    def prior(self, ramp, phase_angle, slope_angle):
        omega = wrap(phase_angle << (16 - self.log2_n), 32)
        eps_wide = (slope_angle * EPS_SCALE[self.case.bw]) >> 16
        eps = int(np.clip(eps_wide, -(2 ** (EPS_W - 1) - 1), 2 ** (EPS_W - 1) - 1))
        phase0 = wrap(-(phase_angle >> 1), 16)
        ramp_prior = wrap(ramp - (eps_wide >> (25 - self.log2_n)), 16)
        return phase0, omega, ramp_prior, eps

    def noise(self, omega, eps):
        """Noise pass: |Y1 - Y2| after turning Y2 back by omega N and eps N per tone."""
        tones = self.tones
        y1 = self.y_ltf1[:, tones + ICFO_SPAN * self.shift - self.ltf1_tones[0]]
        base = omega << self.log2_n
        slope = eps << (self.log2_n - 8)
        angle = np.array([wrap(-((p >> 16) + ((p >> 15) & 1)), 16)
                          for p in (wrap(base + slope * int(k), 32) for k in tones)])
        rot = rotate_round(self.y_ltf2.astype(complex), angle / TURN, 2 ** 16)
        diff = y1 - rot
        total = int(np.sum(diff.real ** 2 + diff.imag ** 2))
        man_scale, exp_scale = LTF_NOISE_SCALE[max(self.n_act, 1)]
        return mfloat(total, man_scale, exp_scale + BW_CODE[self.case.bw])

    def despread(self, symbols, offsets, ramp, omega, eps):
        """Each symbol turned back for its own window, then despread over the first n columns of
        the Hadamard matrix with a scale of 4 / n, which keeps 4 H, and smoothed."""
        tones = self.tones
        coded = []
        for y, offset in zip(symbols, offsets):
            dt = offset - self.n_fft // 2
            base = omega * dt
            slope = ((eps * dt) >> 8) + (ramp << 16)
            phase32 = np.array([wrap(base + slope * int(k), 32) for k in tones])
            angle = np.array([wrap(-((p >> 16) + ((p >> 15) & 1)), 16) for p in phase32])
            rot = rotate_round(y.astype(complex), angle / TURN, 2 ** 16)
            coded.append(np.clip((rot * self.ltf).real, -32768, 32767) +
                         1j * np.clip((rot * self.ltf).imag, -32768, 32767))
        n = len(symbols)
        cols = np.einsum("im,mrk->rik", HADAMARD[:, :n], np.array(coded)) * (4 // n)
        cols[:, self.case.n_ss:, :] = 0
        return smooth(cols, tones, self.k_max, self.smooth, 2)

    def mimo(self, ramp, omega, eps):
        return self.despread(self.y_mltf, self.offsets[1:], ramp, omega, eps)

    def midamble(self, index, ramp, omega, eps):
        mid = self.mids[index]
        return self.despread(mid["y"], mid["offsets"], ramp, omega, eps)

    def pass_tolerance(self, estimate, reference):
        """Per tone, the change that one angle step of the ramp, the common phase or the slope
        makes to the pass, halved over the two directions."""
        _, omega, _, eps = self.prior_fields
        dev = np.zeros(len(self.tones))
        for step in (-1, 1):
            dev += np.max(np.abs(estimate(self.ramp + step, omega, eps) - reference), axis=(0, 1))
            alt_prior = self.prior(self.ramp, self.phase_angle + step, self.slope_angle)
            dev += np.max(np.abs(estimate(self.ramp, alt_prior[1], eps) - reference), axis=(0, 1))
            alt_prior = self.prior(self.ramp, self.phase_angle, self.slope_angle + step)
            dev += np.max(np.abs(estimate(self.ramp, omega, alt_prior[3]) - reference), axis=(0, 1))
        return np.ceil(dev / 2).astype(int) + TOL_BASE

    def model(self):
        self.icfo()
        self.h_hdr = self.ltf_stats(self.ramp)[:, None, :]
        self.prior_fields = self.prior(self.ramp, self.phase_angle, self.slope_angle)
        _, omega, _, eps = self.prior_fields
        self.h_mimo = self.mimo(self.ramp, omega, eps)
        self.sigma2_mimo = self.noise(omega, eps)

        self.h_mid = [self.midamble(i, self.ramp, omega, eps) for i in range(len(self.mids))]

        # Tolerance: the CORDIC angles may be one step off the exact ones
        hdr_dev = np.zeros(len(self.tones))
        for step in (-1, 1):
            alt = self.ltf_stats(self.ramp + step)[:, None, :]
            hdr_dev = np.maximum(hdr_dev, np.max(np.abs(alt - self.h_hdr), axis=(0, 1)))
        self.ltf_stats(self.ramp)
        self.hdr_tol = np.ceil(hdr_dev).astype(int) + TOL_BASE
        self.mimo_tol = self.pass_tolerance(self.mimo, self.h_mimo)
        self.mid_tol = [self.pass_tolerance(lambda r, o, e, i=i: self.midamble(i, r, o, e), h)
                        for i, h in enumerate(self.h_mid)]

    def truth(self, h_ref=None):
        """True channel at the reference time with the removed ramp taken off."""
        h_ref = self.h_ref if h_ref is None else h_ref
        return h_ref * np.exp(-2j * np.pi * self.ramp * self.tones / TURN)[None, None, :]

    def mid_dt(self, index):
        """Mean window offset of a midamble from the reference time."""
        return int(round(np.mean(self.mids[index]["offsets"]))) - self.n_fft // 2

    def prediction_error(self, dt, omega, eps):
        """Phase per tone that a midamble keeps when it is turned back by omega and eps instead of
        the true CFO and slope: the new H carries it, and the pilot tracker follows it."""
        turns = (self.omega - omega / 2 ** 32) * dt + (self.delta / self.n_fft - eps / 2 ** 40) * dt * self.tones
        return np.exp(2j * np.pi * turns)[None, None, :]


def nmse_db(estimate, truth):
    return 10 * np.log10(np.sum(np.abs(estimate - truth) ** 2) / np.sum(np.abs(truth) ** 2))


def check_against_reference():
    """The tone grid, the LTF signs and the smoothing's end tones of this model are the reference model's."""
    for bw, (n_fft, k_max) in NUMEROLOGY.items():
        num = air.NUMEROLOGY[bw]
        assert (num.n_fft, num.k_max) == (n_fft, k_max), f"{bw} MHz numerology"
        tones = occupied(k_max)
        assert np.array_equal(tones, num.occupied), f"{bw} MHz occupied tones"
        assert np.array_equal(1 - 2 * s9_bits(len(tones)), air.ltf_at(bw, tones)), f"{bw} MHz LTF"
        assert sorted(rx.end_tones(num)) == sorted({-k_max, -2, 2, k_max}), f"{bw} MHz end tones"
        # Both half bands hold whole ascending pairs
        assert len(tones) % 2 == 0 and np.all(tones[1::2] == tones[0::2] + 1), f"{bw} MHz pairs"


def write_vectors(out):
    check_against_reference()
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(99)
    stim = open(os.path.join(out, "stimulus.txt"), "w")
    icfo_file = open(os.path.join(out, "expect_icfo.txt"), "w")
    hrec_file = open(os.path.join(out, "expect_hrec.txt"), "w")
    prior_file = open(os.path.join(out, "expect_prior.txt"), "w")
    summary = []
    behind_abort = False
    for ppdu, case in enumerate(CASES):
        p = Ppdu(case, ppdu)
        cut_after_ltf2 = case.abort_after_ltf2 >= 0
        truth = p.truth()
        hdr_nmse = nmse_db(p.h_hdr[:, 0, :], truth[:, 0, :])
        mimo_nmse = nmse_db(p.h_mimo[:, :case.n_ss, :], truth[:, :case.n_ss, :])
        mimo_ratio = mfloat_value(*p.sigma2_mimo) / p.noise_var
        phase0, omega, ramp_prior, eps = p.prior_fields
        omega_true = p.omega * 2 ** 32
        eps_true = p.delta / p.n_fft * 2 ** 40
        mid_truth = [p.truth(mid["h_ref"]) * p.prediction_error(p.mid_dt(i), omega, eps)
                     for i, mid in enumerate(p.mids)]
        mid_nmse = [nmse_db(h[:, :case.n_ss, :], t[:, :case.n_ss, :]) for h, t in zip(p.h_mid, mid_truth)]
        summary.append((ppdu, case.bw, case.n_ss, p.shift, round(p.coherence, 4), int(p.smooth),
                        round(hdr_nmse, 1), round(mimo_nmse, 1), round(mimo_ratio, 3),
                        omega, round(omega_true), eps, round(eps_true),
                        "/".join(f"{v:.1f}" for v in mid_nmse) or "-"))

        # Model against the truth, with the bounds the test promises
        assert p.shift == case.shift, f"case {ppdu}: model shift {p.shift}"
        bound = -min(case.snr_db, 40.0) + 2.0
        if case.taps == "two_path":
            bound += 3.0
        if case.level > 1.0:
            # Clipped on purpose: only the agreement with the model counts
            bound = 0.0
        assert hdr_nmse < bound, f"case {ppdu}: header NMSE {hdr_nmse:.1f} dB"
        assert mimo_nmse < bound, f"case {ppdu}: MIMO NMSE {mimo_nmse:.1f} dB"
        for value in mid_nmse:
            assert value < bound, f"case {ppdu}: midamble NMSE {value:.1f} dB"
        if case.level <= 1.0:
            assert 0.9 < mimo_ratio < 1.1, f"case {ppdu}: MIMO sigma2 ratio {mimo_ratio:.3f}"
        if case.taps != "two_path" and case.level <= 1.0:
            assert abs(eps - eps_true) < 0.05 * abs(eps_true) + (EPS_SCALE[case.bw] >> 16) * 4, \
                f"case {ppdu}: eps {eps} against {eps_true:.0f}"
            assert abs(omega - omega_true) < 2 ** (16 - p.log2_n) * 40, f"case {ppdu}: omega"

        # Training after LTF2 by position: MLTF1 to MLTF4, then the MID symbols in order
        training = [(KIND_MLTF1 + m, p.offsets[m + 1], 0, 0, p.tones, p.y_mltf[m]) for m in range(4)]
        groups = [(0, 4)]
        for mid in p.mids:
            groups.append((len(training), p.n_mid))
            training += [(KIND_MID, offset, m, mid["j"] * case.mid_period, p.tones, y)
                         for m, (offset, y) in enumerate(zip(mid["offsets"], mid["y"]))]
        abort_pos, abort_pair = case.abort_at if case.abort_at else (len(training), 0)
        for first_pos, size in groups:
            if abort_pos == first_pos + size - 1:
                assert abort_pair < ABORT_SILENT_PAIRS, f"case {ppdu}: records before the abort"
        # A group has records only if the abort comes after its last symbol
        sent = [first_pos + size <= abort_pos for first_pos, size in groups]

        # Stimulus
        stim.write(f"C {BW_CODE[case.bw]} {case.ant_mask} {case.n_ss - 1} {case.thresh} "
                   f"{case.smooth_off} {ppdu}\n")
        # LTF1 is read up to k_max + 17, one tone past the model's range, which
        # the estimator must ignore
        extra = (rng.integers(-3000, 3000, N_ANT) + 1j * rng.integers(-3000, 3000, N_ANT))[:, None]
        ltf1_tones = np.append(p.ltf1_tones, p.k_max + ICFO_SPAN + 1)
        symbols = [(KIND_LTF1, 0, 0, 0, ltf1_tones, np.concatenate([p.y_ltf1, extra], axis=1)),
                   (KIND_LTF2, p.offsets[0], 0, 0, p.tones, p.y_ltf2)]
        if not cut_after_ltf2:
            symbols += training
        cut = False
        for pos, (kind, offset, mid_index, dsym, tones, y) in enumerate(symbols):
            if kind == KIND_LTF2:
                stim.write("W\n")
            n_pairs = len(tones) // 2
            for j in range(n_pairs):
                i = 2 * j
                assert tones[i + 1] == tones[i] + 1
                if pos - 2 == abort_pos and j == abort_pair:
                    stim.write("A\n")
                    if case.behind:
                        # The next PPDU's LTF1 follows at once
                        stim.write("E 0\n")
                        cut = True
                        break
                if j == 0 and kind == KIND_LTF1 and behind_abort:
                    gap = 0
                elif j == 0 and kind == KIND_MLTF1:
                    # The HDR symbol is read between LTF2 and MLTF1
                    gap = len(p.tones) + 200
                elif j == 0 and kind == KIND_MID and mid_index == 0:
                    # Data symbols come before each midamble
                    gap = 300
                elif j == 0:
                    gap = 20
                elif case.gaps:
                    gap = int(rng.integers(0, 3)) if rng.random() < 0.2 else 0
                else:
                    gap = 0
                # Masked antennas carry noise here, which the estimator must zero
                pair = y[:, i:i + 2].copy()
                for a in range(N_ANT):
                    if not p.mask[a]:
                        pair[a] = rng.integers(-2000, 2000, 2) + 1j * rng.integers(-2000, 2000, 2)
                values = " ".join(f"{int(pair[a, l].real)} {int(pair[a, l].imag)}"
                                  for l in range(2) for a in range(N_ANT))
                stim.write(f"T {gap} {kind} {offset} {int(j == 0)} {int(j == n_pairs - 1)} "
                           f"{int(tones[i])} {mid_index} {dsym} {values}\n")
            if cut:
                break
        if cut_after_ltf2:
            stim.write(f"E {case.abort_after_ltf2}\nA\n")
        elif not cut:
            stim.write("E 200\n")
        behind_abort = cut_after_ltf2 or cut
        if ppdu == 2:
            stim.write(f"S {KIND_LTF1} {-p.k_max - ICFO_SPAN} {len(ltf1_tones) // 2}\nE 100\n")
            stim.write(f"S {KIND_MLTF1 + 3} {-p.k_max} {len(p.tones) // 2}\nE 100\n")

        # Expected records
        icfo_file.write(f"{ppdu} {p.shift}\n")
        prior_file.write(f"{ppdu} {phase0} {omega} {ramp_prior} {eps} 2 {3 * 2 ** (16 - p.log2_n)} "
                         f"3 {3 * (EPS_SCALE[case.bw] >> 16) + 1}\n")
        # Pass, model, tolerance, truth, streams, offset of the truth's phase error, and the
        # tolerance when the estimator's prior equals the model's
        passes = [(0, p.h_hdr, p.hdr_tol, truth, 1, 0, p.hdr_tol)]
        if not cut_after_ltf2 and sent[0]:
            passes.append((1, p.h_mimo, p.mimo_tol, truth, case.n_ss, 0, p.mimo_tol))
        for i in range(len(p.mids)):
            if not cut_after_ltf2 and sent[i + 1]:
                tight = np.full(len(p.tones), TOL_BASE)
                passes.append((2, p.h_mid[i], p.mid_tol[i], p.truth(p.mids[i]["h_ref"]), case.n_ss,
                               p.mid_dt(i), tight))
        for pass_id, h, tol, true_h, n_ss, dt, tol_tight in passes:
            # Every pass carries the noise pass's sigma^2, the header pass on its last record
            sig_exp, sig_man = p.sigma2_mimo
            n_pairs = len(p.tones) // 2
            # An abort after LTF2 drops the header pass's last pair, which waits for the noise pass
            n_sent = n_pairs - 1 if cut_after_ltf2 else n_pairs
            for j in range(n_sent):
                first = j == 0
                last = j == n_pairs - 1
                with_sigma = pass_id != 0 or last
                lanes = (2 * j, 2 * j + 1) if p.tones[2 * j] % 2 == 0 else (2 * j + 1, 2 * j)
                for i in lanes:
                    k = int(p.tones[i])
                    model_vals = []
                    truth_vals = []
                    for a in range(N_ANT):
                        for s in range(4):
                            model = h[a, s, i] if s < h.shape[1] else 0
                            true = true_h[a, s, i] if s < n_ss else 0
                            model_vals.append(f"{int(np.real(model))} {int(np.imag(model))}")
                            truth_vals.append(f"{true.real:.2f} {true.imag:.2f}")
                    hrec_file.write(f"{pass_id} {ppdu} {int(first)} {int(last)} {k} {n_ss - 1} "
                                    f"{sig_exp if with_sigma else 0} {sig_man if with_sigma else 0} "
                                    f"{tol[i]} {bound:.1f} {p.noise_var:.3f} {p.ramp} "
                                    f"{dt} {p.omega:.12e} {p.delta / p.n_fft:.12e} {tol_tight[i]} "
                                    + " ".join(model_vals) + " " + " ".join(truth_vals) + "\n")
    for handle in (stim, icfo_file, hrec_file, prior_file):
        handle.close()
    with open(os.path.join(out, "model_summary.txt"), "w") as handle:
        handle.write("ppdu bw n_ss shift coherence smooth hdr_nmse_db mimo_nmse_db sigma2_ratio "
                     "omega omega_true eps eps_true mid_nmse_db\n")
        for row in summary:
            handle.write(" ".join(str(v) for v in row) + "\n")
    return summary


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    for row in write_vectors(args.out):
        print(" ".join(str(v) for v in row))


if __name__ == "__main__":
    main()

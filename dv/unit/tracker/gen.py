#!/usr/bin/env python3
"""Pilot tracker vectors: equalized symbols with a prior, a residual phase and
slope, per-stream SINR, and a NumPy model of the specification's pilot-tracking
steps for the expected corrected tones. PPDUs with the channel update on carry
their pilots again in the data pass, and every data pass tone is expected on
the updater's output with its corrected streams and the applied angle."""
import argparse
from pathlib import Path

import numpy as np

K_MAX = {0: 241, 1: 481, 2: 961}
N_PILOTS = {0: 16, 1: 32, 2: 64}
FFT_SIZE = {0: 512, 1: 1024, 2: 2048}
BITS = {0: 1, 1: 2, 2: 4, 3: 6, 4: 8, 5: 10, 6: 12}
KIND_HDR, KIND_DATA = 2, 7


def lfsr(length, taps, n_bits):
    state = (1 << length) - 1
    out = []
    for _ in range(n_bits):
        bit = ((state >> taps[0]) ^ (state >> taps[1])) & 1
        out.append(bit)
        state = ((state << 1) | bit) & ((1 << length) - 1)
    return np.array(out)


S9 = lfsr(9, (8, 4), 511)
S7 = lfsr(7, (6, 3), 127)


def tone_plan(bw):
    k_max = K_MAX[bw]
    occupied = [k for k in range(-k_max, k_max + 1) if abs(k) >= 2]
    half = [17 + 30 * j for j in range(N_PILOTS[bw] // 2)]
    pilots = sorted([-k for k in half] + half)
    ltf = {k: 1 - 2 * S9[n % 511] for n, k in enumerate(occupied)}
    data = [k for k in occupied if k not in pilots]
    return pilots, data, ltf


def unit_scale(mod):
    return 1.0 if mod == 0 else np.sqrt(3.0 / (2.0 * (2 ** BITS[mod] - 1)))


def prior_phase(prior, offset, tones):
    """Predicted phase in turns, with the same modular arithmetic as the prior's units."""
    phase0, omega, ramp, eps = prior
    intercept = ((phase0 << 24) + (((omega * offset) % 2 ** 32) << 8)) % 2 ** 40
    slope = ((ramp << 24) + eps * offset) % 2 ** 40
    return ((intercept + slope * np.asarray(tones, dtype=object)) % 2 ** 40).astype(float) / 2 ** 40


def to_mfloat(value):
    """SINR mini-float (mantissa, exponent), value = man * 2^(exp - 11), zero as (0, -32)."""
    if value <= 0:
        return 0, -32
    exp = int(np.floor(np.log2(value)))
    man = int(round(value * 2.0 ** (11 - exp)))
    if man == 4096:
        man, exp = 2048, exp + 1
    if exp < -32:
        return 0, -32
    return man, min(exp, 31)


def combined_pilots(pilot_x, sinr, signs, n_active, per_symbol=True):
    """Pilots combined over the streams with SINR weights. Each pilot is weighted first relative
    to E[p], its largest SINR exponent, each weighted stream rounded down to the Q8 grid (zero
    SINR or more than 15 octaves below E[p] leaves a stream out). The sum is then shifted right
    by E - E[p] with rounding half up, E the largest E[p] of the symbol, and a pilot more than 15
    octaves below E is 0. per_symbol=False gives the former rule, which stops at E[p]."""
    z_rel = np.zeros(pilot_x.shape[0], dtype=complex)
    top = np.full(pilot_x.shape[0], None)
    for p in range(pilot_x.shape[0]):
        used = [s for s in range(n_active) if sinr[p][s][0] != 0]
        if not used:
            continue
        top[p] = max(sinr[p][s][1] for s in used)
        for s in used:
            man, exp = sinr[p][s]
            if top[p] - exp > 15:
                continue
            scale = 2.0 ** (11 + top[p] - exp)
            z_rel[p] += signs[p, s] * complex(np.floor(pilot_x[p, s].real * man / scale),
                                              np.floor(pilot_x[p, s].imag * man / scale))
    live = [e for e in top if e is not None]
    if not per_symbol or not live:
        return z_rel
    reference = max(live)
    z = np.zeros_like(z_rel)
    for p in range(len(z)):
        if top[p] is None or reference - top[p] > 15:
            continue
        step = 2.0 ** (reference - top[p])
        z[p] = complex(np.floor(z_rel[p].real / step + 0.5), np.floor(z_rel[p].imag / step + 0.5))
    return z


def track_model(pilot_x, sinr, pilots, ltf, u, n_active, prior, offset, data_tones, data_x,
                per_symbol=True):
    """Tracker reference: SINR-weighted combining, derotation by the prior, coarse slope from
    neighbours, fine slope from pilots half the grid apart, phase from the sum."""
    signs = np.array([[ltf[k] * (1 - 2 * S7[(u + s) % 127]) for s in range(4)] for k in pilots])
    z = combined_pilots(pilot_x, sinr, signs, n_active, per_symbol)
    z = z * np.exp(-2j * np.pi * prior_phase(prior, offset, pilots))
    mid = len(pilots) // 2
    pairs = [p for p in range(1, len(pilots)) if p != mid]
    coarse = np.angle(sum(z[p] * np.conj(z[p - 1]) for p in pairs)) / 30.0
    lag = pilots[mid] - pilots[0]
    turn = np.angle(np.sum(z[mid:] * np.conj(z[:mid])))
    slope = coarse + np.angle(np.exp(1j * (turn - coarse * lag))) / lag
    phase = np.angle(np.sum(z * np.exp(-1j * slope * np.array(pilots))))
    total = 2 * np.pi * prior_phase(prior, offset, data_tones) + phase + slope * np.array(data_tones)
    return data_x * np.exp(-1j * total)[:, None], phase, slope, total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    stimulus, expected, expected_upd, priors = [], [], [], []
    worst = 0.0
    ppdu = 0
    even = [38.0] * 4
    # Unequal streams: one column the channel resolves and others it cannot, as past its rank,
    # one stream more than 15 octaves below the best and some pilots with zero SINR.
    # Faded pilots: on the last number of pilots every stream lies 4 to 12 dB below its noise,
    # as in a deep fade of a frequency-selective channel, in HDR and DATA alike.
    plan = [(0, 2, 1, 3, even, 0), (0, 6, 4, 3, even, 0), (1, 4, 2, 2, even, 0),
            (2, 6, 4, 2, even, 0), (2, 1, 3, 2, even, 0), (0, 3, 1, 2, even, 0),
            (1, 2, 4, 3, [36.0, -3.0, 12.0, -13.0], 0), (0, 1, 3, 3, [-2.0, 39.0, -1.0, 0.0], 0),
            (1, 3, 2, 3, [30.0, 27.0, 0.0, 0.0], 10), (2, 2, 4, 2, [33.0] * 4, 20),
            (0, 4, 3, 3, [32.0, 35.0, 29.0, 0.0], 5)]
    # The channel update on: the data pass carries the pilots again
    updated = [(0, 3, 4, 3, even, 0), (2, 2, 2, 2, even, 0), (1, 1, 1, 2, even, 0)]
    plan = [entry + (False, None) for entry in plan] + [entry + (True, None) for entry in updated]
    # Pilot sequence indices past 127 with stream 3 far above the others, so
    # that its pilot sign alone sets the phase. Symbols 254, 381 and 508 put
    # stream 3 on index 4 after the wrap, where a missed wrap (index 3) gives
    # the other sign.
    strong_3 = [-2.0, -2.0, -2.0, 36.0]
    plan += [(0, 3, 4, 5, strong_3, 0, False, [126, 127, 254, 381, 508]),
             (1, 2, 4, 2, strong_3, 0, True, [254, 508])]
    unweighted_worst = 0.0
    faded_worst = 0.0
    former_worst = 0.0
    for bw, mod, n_ss, n_sym, snr_db, n_faded, update, dsyms in plan:
        pilots, data, ltf = tone_plan(bw)
        n = FFT_SIZE[bw]
        prior = (int(rng.integers(0, 2 ** 16)), int(rng.integers(-2 ** 22, 2 ** 22)),
                 int(rng.integers(-2 ** 15, 2 ** 15)), int(rng.integers(-16000, 16000)))
        priors.append(f"{ppdu} " + " ".join(str(v) for v in prior))
        unequal = snr_db is not even and n_faded == 0
        faded = rng.choice(len(pilots), n_faded, replace=False) if n_faded else []
        symbols = [(KIND_HDR, 0)] + [(KIND_DATA, d) for d in (dsyms or range(n_sym))]
        for kind, dsym in symbols:
            u = 0 if kind == KIND_HDR else dsym + 1
            sym_mod = 0 if kind == KIND_HDR else mod
            active = 1 if kind == KIND_HDR else n_ss
            offset = int(rng.integers(0, 2 ** 21))
            residual_phase = rng.uniform(-np.pi, np.pi)
            residual_slope = rng.uniform(-1, 1) * 2 * np.pi * 2.0 / n
            grid = 256.0 / unit_scale(sym_mod)
            tones = pilots + data
            x = np.zeros((len(tones), 4), dtype=complex)
            for t, k in enumerate(tones):
                for s in range(active):
                    if t < len(pilots):
                        value = grid * ltf[k] * (1 - 2 * S7[(u + s) % 127])
                    elif sym_mod == 0:
                        value = 256.0 * (2 * rng.integers(0, 2) - 1)
                    else:
                        top = 2 ** (BITS[sym_mod] // 2) - 1
                        value = 256.0 * complex(2 * rng.integers(0, top + 1) - top,
                                                2 * rng.integers(0, top + 1) - top)
                    x[t, s] = value
            theta = (2 * np.pi * prior_phase(prior, offset, tones) + residual_phase
                     + residual_slope * np.array(tones))
            # Per-tone SINR within 3 dB of the stream's level, with noise to match
            levels = even if kind == KIND_HDR else snr_db
            snr = np.array(levels)[None, :] + rng.uniform(-3.0, 3.0, (len(tones), 4))
            for t in faded:
                snr[t] = rng.uniform(-12.0, -4.0, 4)
            noise = grid * 10 ** (-snr / 20) / np.sqrt(2)
            rx = x * np.exp(1j * theta)[:, None]
            rx[:, :active] += noise[:, :active] * (rng.standard_normal((len(tones), active))
                                                   + 1j * rng.standard_normal((len(tones), active)))
            rx = np.clip(np.round(rx.real), -32768, 32767) + 1j * np.clip(np.round(rx.imag), -32768, 32767)
            sinr = [[to_mfloat(10 ** (snr[t, s] / 10)) for s in range(4)] for t in range(len(tones))]
            if unequal and kind == KIND_DATA:
                for t in rng.choice(len(pilots), 3, replace=False):
                    sinr[t][0] = to_mfloat(0.0)
            # Data pass: rows of rx in ascending tone order, pilots included with the update on
            passed = sorted(range(len(tones)) if update and kind == KIND_DATA
                            else range(len(pilots), len(tones)), key=lambda t: tones[t])
            corrected, phase, slope, total = track_model(rx[:len(pilots)], sinr, pilots, ltf, u,
                                                         active, prior, offset,
                                                         [tones[t] for t in passed], rx[passed])
            error = max(abs(np.angle(np.exp(1j * (phase - residual_phase)))),
                        abs(slope - residual_slope) * K_MAX[bw])
            worst = max(worst, error)
            if n_faded:
                faded_worst = max(faded_worst, error)
                _, phase_former, slope_former, _ = track_model(rx[:len(pilots)], sinr, pilots, ltf, u,
                                                            active, prior, offset, data,
                                                            rx[len(pilots):], per_symbol=False)
                former_worst = max(former_worst,
                                   abs(np.angle(np.exp(1j * (phase_former - residual_phase)))),
                                   abs(slope_former - residual_slope) * K_MAX[bw])
            if unequal and kind == KIND_DATA:
                flat = [[(2048, 0)] * 4 for _ in pilots]
                _, phase_flat, slope_flat, _ = track_model(rx[:len(pilots)], flat, pilots, ltf, u,
                                                        active, prior, offset, data,
                                                        rx[len(pilots):])
                unweighted_worst = max(unweighted_worst,
                                       abs(np.angle(np.exp(1j * (phase_flat - residual_phase)))),
                                       abs(slope_flat - residual_slope) * K_MAX[bw])
            read = list(range(len(pilots))) + passed
            for n, t in enumerate(read):
                is_pilot = t < len(pilots)
                gap = int(rng.integers(1, 4)) if rng.random() < 0.1 else 0
                fields = [gap, bw, kind, ppdu, dsym, tones[t], int(is_pilot), t if is_pilot else 0,
                          int(n == 0), int(n == len(read) - 1), offset, n_ss - 1]
                for s in range(4):
                    fields += [int(rx[t, s].real), int(rx[t, s].imag)]
                for s in range(4):
                    fields += list(sinr[t][s])
                stimulus.append(" ".join(str(v) for v in fields))
            for n, t in enumerate(passed):
                is_pilot = t < len(pilots)
                values = [v for s in range(4) for v in sinr[t][s]]
                for s in range(4):
                    values += [corrected[n, s].real, corrected[n, s].imag]
                line = (f"{ppdu} {kind} {dsym} {tones[t]} {int(n == 0)} {int(n == len(passed) - 1)} "
                        + " ".join(str(v) for v in values[:8]) + " "
                        + " ".join(f"{v:.3f}" for v in values[8:]))
                if not is_pilot:
                    expected.append(line)
                if kind == KIND_DATA:
                    # Applied angle, full turn 2^16, wrapped to [-2^15, 2^15)
                    angle = -total[n] / (2 * np.pi) * 2 ** 16
                    angle = (angle + 2 ** 15) % 2 ** 16 - 2 ** 15
                    expected_upd.append(f"{int(is_pilot)} {t if is_pilot else 0} {line} {angle:.2f}")
        ppdu += 1
    (out / "stimulus.txt").write_text("\n".join(stimulus) + "\n")
    (out / "expected.txt").write_text("\n".join(expected) + "\n")
    (out / "priors.txt").write_text("\n".join(priors) + "\n")
    (out / "expected_upd.txt").write_text("\n".join(expected_upd) + "\n")
    print(f"{len(stimulus)} tones in, {len(expected)} out, {len(expected_upd)} to the updater; model estimate error up to {worst:.4f} rad"
          f" ({unweighted_worst:.4f} rad with equal stream weights on the unequal-SINR PPDUs)")
    print(f"faded-pilot PPDUs: model estimate error up to {faded_worst:.4f} rad, "
          f"{former_worst:.4f} rad with weights relative to each pilot's strongest stream")
    if worst > 0.1:
        raise SystemExit("model estimate far from the applied residual")
    if former_worst < 4 * faded_worst:
        raise SystemExit("the faded-pilot PPDUs no longer tell the two weightings apart")


if __name__ == "__main__":
    main()

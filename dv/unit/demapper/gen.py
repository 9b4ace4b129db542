#!/usr/bin/env python3
"""Demapper vectors and max-log soft bits from a brute-force NumPy model."""
import argparse
from pathlib import Path

import numpy as np

BITS = {0: 1, 1: 2, 2: 4, 3: 6, 4: 8, 5: 10, 6: 12}
KIND_HDR, KIND_DATA, KIND_MLTF1 = 2, 7, 3
TIE_MARGIN = 0.02


def axis_bits(mod):
    return 1 if mod == 0 else BITS[mod] // 2


def unit_power(mod):
    if mod == 0:
        return 1.0
    points = 2 ** BITS[mod]
    return 3.0 / (2.0 * (points - 1))


def axis_metrics(x_q8, a):
    """min over b=1 minus min over b=0 of (x - level)^2, per axis bit, first bit first."""
    u = np.arange(2 ** a)
    gray = u ^ (u >> 1)
    levels = 2 * u - (2 ** a - 1)
    dist = (x_q8 / 256.0 - levels) ** 2
    out = []
    for t in range(a):
        bit = (gray >> (a - 1 - t)) & 1
        out.append(dist[bit == 1].min() - dist[bit == 0].min())
    return out


def soft_bits(x, mod, sinr, shift):
    """Unrounded soft bits of one stream, in output bit order."""
    a = axis_bits(mod)
    scale = sinr * unit_power(mod) * 2.0 ** shift / 16.0
    values = axis_metrics(x.real, a)
    if mod != 0:
        values += axis_metrics(x.imag, a)
    return [scale * v for v in values]


def edge_value(rng, a):
    choice = rng.integers(0, 6)
    if choice == 0:
        return int(rng.choice([-32768, 32767, -32767, 0, 1, -1]))
    if choice == 1:
        level = 2 * rng.integers(0, 2 ** a) - (2 ** a - 1)
        return int(level * 256 + rng.integers(-2, 3))
    if choice == 2:
        boundary = 2 * rng.integers(-(2 ** (a - 1)), 2 ** (a - 1) + 1)
        return int(boundary * 256 + rng.integers(-2, 3))
    span = (2 ** a + 2) * 256
    return int(np.clip(rng.integers(-span, span + 1), -32768, 32767))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tones", type=int, default=600)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    stimulus, expected = [], []
    cases = [(KIND_HDR, 0)] + [(KIND_DATA, mod) for mod in range(7)]
    for kind, mod in cases:
        for _ in range(args.tones):
            ppdu = int(rng.integers(0, 256))
            dsym = int(rng.integers(0, 512)) if kind == KIND_DATA else 0
            n_ss_m1 = int(rng.integers(0, 4))
            shift = int(rng.integers(0, 16)) if rng.random() < 0.3 else 4
            drop = int(rng.integers(0, 12))
            pilot = int(drop == 0)
            aborted = int(drop == 1)
            stale = int(drop == 2)
            out_kind = KIND_MLTF1 if drop == 3 else kind
            gap = int(rng.integers(0, 3)) if rng.random() < 0.3 else 0
            eff_mod = 0 if kind == KIND_HDR else mod
            eff_nss = 1 if kind == KIND_HDR else n_ss_m1 + 1
            a = axis_bits(eff_mod)
            fields = [gap, out_kind, ppdu, dsym, pilot, aborted, stale, mod, n_ss_m1, shift]
            llrs = np.zeros((4, 12), dtype=np.int64)
            ties = np.zeros((4, 12), dtype=np.int64)
            sat_lo = sat_hi = 0
            for s in range(4):
                if rng.random() < 0.4:
                    re, im = edge_value(rng, a), edge_value(rng, a)
                else:
                    span = (2 ** a + 1) * 256
                    re, im = (int(v) for v in rng.integers(-span, span + 1, 2))
                    re, im = (int(np.clip(v, -32768, 32767)) for v in (re, im))
                man = int(rng.integers(2048, 4096)) if rng.random() > 0.03 else 0
                exp = int(rng.integers(-14, 12)) if rng.random() > 0.05 else int(rng.integers(-32, 32))
                fields += [re, im, man, exp]
                if s >= eff_nss:
                    continue
                sinr = man * 2.0 ** (exp - 11)
                for b, v in enumerate(soft_bits(complex(re, im), eff_mod, sinr, shift)):
                    rounded = int(np.floor(v + 0.5))
                    llrs[s, b] = max(-127, min(127, rounded))
                    near_tie = abs((v - np.floor(v)) - 0.5) < TIE_MARGIN + 1e-4 * abs(v) and abs(v) < 128.5
                    ties[s, b] = int(near_tie)
                    near_sat = abs(abs(v) - 127.5) < TIE_MARGIN + 0.02
                    if abs(rounded) > 127:
                        sat_hi += 1
                        sat_lo += 0 if near_sat else 1
                    elif near_sat:
                        sat_hi += 1
            stimulus.append(" ".join(str(f) for f in fields))
            if drop <= 3:
                continue
            n_bits = 1 if eff_mod == 0 else BITS[eff_mod]
            expected.append(" ".join(str(v) for v in
                                     [n_bits, ppdu, dsym, sat_lo, sat_hi]
                                     + list(llrs.ravel()) + list(ties.ravel())))
    (out / "stimulus.txt").write_text("\n".join(stimulus) + "\n")
    (out / "expected.txt").write_text("\n".join(expected) + "\n")
    print(f"{len(stimulus)} tones, {len(expected)} kept")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Detector vectors: random bins and weight rows, x = G y in exact integer NumPy."""
import argparse
from pathlib import Path

import numpy as np

KIND_HDR, KIND_DATA, KIND_MLTF2 = 2, 7, 4
G_FRAC = 15


def apply_exponent(total, exponent):
    right = G_FRAC - exponent
    if right > 0:
        value = (total + (1 << (right - 1))) >> right
    else:
        value = total << (-right)
    return max(-32768, min(32767, value))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tones", type=int, default=3000)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    stimulus, expected = [], []
    for index in range(args.tones):
        kind = KIND_HDR if rng.random() < 0.2 else KIND_DATA
        ppdu = int(rng.integers(0, 256))
        drop = int(rng.integers(0, 15))
        out_kind = KIND_MLTF2 if drop == 0 else kind
        aborted = int(drop == 1)
        stale = int(drop == 2)
        n_ss_m1 = int(rng.integers(0, 4))
        tone = int(rng.integers(-961, 962))
        gap = int(rng.integers(1, 4)) if rng.random() < 0.2 else 0
        full_scale = rng.random() < 0.1
        y_span = 32768 if full_scale else int(rng.choice([256, 4096, 32768]))
        g_span = 32768 if full_scale else int(rng.choice([128, 2048, 32768]))
        y = rng.integers(-y_span, y_span, (4, 2))
        g = rng.integers(-g_span, g_span, (4, 4, 2))
        if full_scale:
            y[:] = -32768
            g[:] = int(rng.choice([-32768, 32767]))
        exponents = rng.integers(-32, 32, 4) if rng.random() < 0.1 else rng.integers(-6, 10, 4)
        sinr = [(int(rng.integers(2048, 4096)), int(rng.integers(-32, 32))) for _ in range(4)]
        fields = [gap, out_kind, ppdu, int(rng.integers(0, 512)), tone, int(rng.integers(0, 2)),
                  int(rng.integers(0, 64)), int(index % 7 == 0), int(index % 7 == 6), aborted,
                  stale, n_ss_m1]
        fields += list(y.ravel()) + list(g.ravel()) + list(exponents)
        fields += [v for pair in sinr for v in pair]
        stimulus.append(" ".join(str(int(v)) for v in fields))
        if drop <= 2:
            continue
        n_ss = 1 if kind == KIND_HDR else n_ss_m1 + 1
        x = []
        for s in range(4):
            if s >= n_ss:
                x += [0, 0]
                continue
            total_re = sum(int(g[s, r, 0]) * int(y[r, 0]) - int(g[s, r, 1]) * int(y[r, 1])
                           for r in range(4))
            total_im = sum(int(g[s, r, 0]) * int(y[r, 1]) + int(g[s, r, 1]) * int(y[r, 0])
                           for r in range(4))
            x += [apply_exponent(total_re, int(exponents[s])),
                  apply_exponent(total_im, int(exponents[s]))]
        expected.append(" ".join(str(v) for v in [ppdu % 2, tone] + x))
    (out / "stimulus.txt").write_text("\n".join(stimulus) + "\n")
    (out / "expected.txt").write_text("\n".join(expected) + "\n")
    print(f"{len(stimulus)} tones, {len(expected)} kept")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Stimulus and expected bins for the FFT testbench."""
import argparse
from pathlib import Path

import numpy as np

N_ANT = 4
FULL_SCALE = 32767
SCALE = {9: 6, 10: 6, 11: 7}
EXP_FRAC = 16
# Minimum SQNR in dB per frame kind; the -12 dBFS figures are the specification's bound
MIN_SQNR = {"gaussian": 55, "full_scale": 55, "tone": 55, "gaussian_low": 50, "gaussian_floor": 45}
KINDS = list(MIN_SQNR)


def gaussian(rng, n, dbfs):
    sigma = (1 << 15) * 10 ** (dbfs / 20) / np.sqrt(2)
    x = rng.normal(0, sigma, (n, N_ANT)) + 1j * rng.normal(0, sigma, (n, N_ANT))
    return x


def quantize(x):
    re = np.clip(np.round(x.real), -FULL_SCALE - 1, FULL_SCALE)
    im = np.clip(np.round(x.imag), -FULL_SCALE - 1, FULL_SCALE)
    return re + 1j * im


def frames_for(rng, log2n):
    n = 1 << log2n
    frames = []
    for _ in range(3):
        frames.append(("gaussian", gaussian(rng, n, -12.0)))
    # Largest feed: full-scale 12-bit samples times 8, as the feeder scales them
    full = 8 * (
        rng.integers(-2048, 2048, (n, N_ANT)) + 1j * rng.integers(-2048, 2048, (n, N_ANT))
    )
    frames.append(("full_scale", full))
    amplitude = 0.9 * FULL_SCALE * 2 ** SCALE[log2n] / n
    bins = rng.integers(0, n, N_ANT)
    t = np.arange(n)[:, None]
    tone = amplitude * np.exp(2j * np.pi * bins[None, :] * t / n)
    frames.append(("tone", tone))
    frames.append(("gaussian_low", gaussian(rng, n, -30.0)))
    # The bottom of the input range, -30 dBFS of 12 bits after the feeder's gain of 8
    frames.append(("gaussian_floor", gaussian(rng, n, -36.0)))
    return [(kind, quantize(x)) for kind, x in frames]


def write_case(out, log2n, gap_pct, flush, frames):
    n = 1 << log2n
    out.append(f"{log2n} {gap_pct} {flush} {len(frames)}")
    out.append(" ".join(f"{KINDS.index(kind)} {MIN_SQNR[kind]}" for kind, _ in frames))
    for _, x in frames:
        for row in x:
            out.append(" ".join(f"{int(v.real)} {int(v.imag)}" for v in row))
    for _, x in frames:
        y = np.fft.fft(x, axis=0) / 2 ** SCALE[log2n]
        q = np.round(y * EXP_FRAC)
        for row in q:
            out.append(" ".join(f"{int(v.real)} {int(v.imag)}" for v in row))
    assert len(frames[0][1]) == n


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Per size: back to back, then gaps with a flush after every window, then
    # gaps with the windows back to back
    cases = []
    for log2n in (9, 10, 11):
        cases.append((log2n, 0, 0, frames_for(rng, log2n)))
        frames = frames_for(rng, log2n)
        cases.append((log2n, 30, 1, [frames[0], frames[3], frames[1]]))
        cases.append((log2n, 30, 0, frames_for(rng, log2n)[:2]))

    lines = [str(len(cases))]
    for log2n, gap_pct, flush, frames in cases:
        write_case(lines, log2n, gap_pct, flush, frames)
    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / "fft_cases.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()

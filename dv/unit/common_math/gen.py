"""Vectors and NumPy goldens for the complex multiplier, CORDICs and reciprocal."""
import argparse
from pathlib import Path

import numpy as np

N = 3000
FRAC = 4  # expected values carry 4 fraction bits


def rand_signed(rng, width, n):
    values = rng.integers(-(1 << (width - 1)), 1 << (width - 1), n)
    edges = np.array([-(1 << (width - 1)), (1 << (width - 1)) - 1, 0, 1, -1])
    values[: len(edges)] = edges
    return values


def hexw(value, width):
    return f"{int(value) & ((1 << width) - 1):0{(width + 3) // 4}x}"


def write(path, rows):
    path.write_text("\n".join(" ".join(r) for r in rows) + "\n")


def cmul(rng, out, conj):
    a_w, b_w, out_w, shift = 16, 16, 16, 15
    ar, ai = rand_signed(rng, a_w, N), rand_signed(rng, a_w, N)
    br, bi = rand_signed(rng, b_w, N), rand_signed(rng, b_w, N)
    # Every sign combination of full-scale operands, to reach both saturation limits
    corners = np.array([[1 - 2 * (k >> bit & 1) for bit in range(4)] for k in range(16)])
    full = np.where(corners > 0, (1 << 15) - 1, -(1 << 15))
    ar[5:21], ai[5:21], br[5:21], bi[5:21] = full.T
    if conj:
        pr, pi = ar * br + ai * bi, ai * br - ar * bi
    else:
        pr, pi = ar * br - ai * bi, ar * bi + ai * br
    lo, hi = -(1 << (out_w - 1)), (1 << (out_w - 1)) - 1
    # Round half up, then saturate
    er = np.clip(np.floor(pr / 2**shift + 0.5), lo, hi).astype(np.int64)
    ei = np.clip(np.floor(pi / 2**shift + 0.5), lo, hi).astype(np.int64)
    rows = [[hexw(v, 16) for v in r] for r in zip(ar, ai, br, bi, er, ei)]
    write(out / f"cmul{int(conj)}.hex", rows)


def cordic_vec(rng, out):
    in_w = 16
    x, y = rand_signed(rng, in_w, N), rand_signed(rng, in_w, N)
    small = rng.integers(-40, 40, (2, 200))
    x[100:300], y[100:300] = small
    mag = np.hypot(x, y)
    angle = np.arctan2(y, x) / (2 * np.pi) * 2**16
    rows = [
        [hexw(a, in_w), hexw(b, in_w), hexw(round(m * 2**FRAC), 32), hexw(round(t * 2**FRAC), 32)]
        for a, b, m, t in zip(x, y, mag, angle)
    ]
    write(out / "cordic_vec.hex", rows)


def cordic_rot(rng, out):
    w = 16
    x, y = rand_signed(rng, w, N), rand_signed(rng, w, N)
    angle = rng.integers(-(1 << 15), 1 << 15, N)
    angle[:4] = [-(1 << 15), (1 << 14), -(1 << 14), (1 << 15) - 1]
    z = (x + 1j * y) * np.exp(2j * np.pi * angle / 2**16)
    lim = 2 ** (w - 1)
    zr = np.clip(z.real, -lim, lim - 1)
    zi = np.clip(z.imag, -lim, lim - 1)
    rows = [
        [hexw(a, w), hexw(b, w), hexw(t, 16), hexw(round(r * 2**FRAC), 32), hexw(round(i * 2**FRAC), 32)]
        for a, b, t, r, i in zip(x, y, angle, zr, zi)
    ]
    write(out / "cordic_rot.hex", rows)


def recip(rng, out, in_w):
    x = np.concatenate(
        [
            np.array([0, 1, 2, 3, (1 << in_w) - 1, 1 << (in_w - 1), (1 << (in_w - 1)) + 1]),
            rng.integers(1, 1 << in_w, N // 2, dtype=np.uint64),
            (np.uint64(1) << rng.integers(0, in_w, N // 2).astype(np.uint64))
            + rng.integers(0, 4, N // 2).astype(np.uint64),
        ]
    ).astype(np.uint64)
    x = np.minimum(x, (1 << in_w) - 1)
    # Reciprocal as 64-bit fixed point with 64 fraction bits, written in hex
    rows = []
    for v in x:
        v = int(v)
        inv = 0 if v == 0 else (1 << (64 + in_w)) // v
        rows.append([hexw(v, in_w), f"{inv:032x}"])
    write(out / f"recip{in_w}.hex", rows)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    cmul(rng, out, False)
    cmul(rng, out, True)
    cordic_vec(rng, out)
    cordic_rot(rng, out)
    recip(rng, out, 32)
    recip(rng, out, 20)


if __name__ == "__main__":
    main()

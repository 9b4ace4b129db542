#!/usr/bin/env python3
"""Symbol list and expected read order of the symbol buffer, from the specification."""
import argparse
from pathlib import Path

import numpy as np

K_MAX = {0: 241, 1: 481, 2: 961}
N_PILOTS = {0: 16, 1: 32, 2: 64}
FFT_SIZE = {0: 512, 1: 1024, 2: 2048}
LTF1, LTF2, HDR, MLTF1, MLTF4, DATA = 0, 1, 2, 3, 6, 7


def pilot_tones(bw):
    half = [17 + 30 * j for j in range(N_PILOTS[bw] // 2)]
    return sorted([-k for k in half] + half)


def occupied(bw):
    k_max = K_MAX[bw]
    return [k for k in range(-k_max, k_max + 1) if abs(k) >= 2]


def read_order(bw, kind, shift):
    """(tone, bin, pilot, pidx) of each tone of a read, in output order."""
    n = FFT_SIZE[bw]
    if kind == LTF1:
        k_max = K_MAX[bw] + 16
        return [(k, k % n, 0, 0) for k in range(-k_max, k_max + 1)]
    offset = 16 * shift
    if kind == HDR or kind == DATA:
        pilots = pilot_tones(bw)
        order = [(k, (k + offset) % n, 1, p) for p, k in enumerate(pilots)]
        order += [(k, (k + offset) % n, 0, 0) for k in occupied(bw) if k not in pilots]
        return order
    return [(k, (k + offset) % n, 0, 0) for k in occupied(bw)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    plan = [(0, 2, False), (0, 1, False), (0, 3, True), (0, 2, False), (1, 1, False),
            (1, 2, True), (2, 2, False), (2, 1, False), (0, 1, False)]
    symbols, expected = [], []
    for ppdu, (bw, n_sym, aborted) in enumerate(plan):
        shift = int(rng.integers(-1, 2))
        kinds = [(LTF1, 0), (LTF2, 0), (HDR, 0)] + [(MLTF1 + m, 0) for m in range(4)]
        kinds += [(DATA, d) for d in range(n_sym)]
        abort_at = int(rng.integers(1, len(kinds))) if aborted else -1
        if aborted:
            kinds = kinds[:abort_at + 1]
        for index, (kind, dsym) in enumerate(kinds):
            last = int(kind == DATA and dsym == n_sym - 1)
            symbols.append(f"{ppdu} {kind} {dsym} {last} {bw} {shift} {int(index == abort_at)}")
            order = read_order(bw, kind, shift)
            for position, (tone, bin_, pilot, pidx) in enumerate(order):
                first = int(position == 0)
                final = int(position == len(order) - 1)
                expected.append(f"{ppdu} {kind} {dsym} {tone} {bin_} {pilot} {pidx} {first} {final} "
                                f"{int(aborted)}")
    (out / "symbols.txt").write_text("\n".join(symbols) + "\n")
    (out / "expected.txt").write_text("\n".join(expected) + "\n")
    print(f"{len(symbols)} symbols, {len(expected)} tones")


if __name__ == "__main__":
    main()

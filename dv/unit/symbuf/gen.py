#!/usr/bin/env python3
"""Symbol list and expected read order of the symbol buffer, from the specification."""
import argparse
from pathlib import Path

import numpy as np

K_MAX = {0: 241, 1: 481, 2: 961}
N_PILOTS = {0: 16, 1: 32, 2: 64}
FFT_SIZE = {0: 512, 1: 1024, 2: 2048}
LTF1, LTF2, HDR, MLTF1, MLTF4, DATA = 0, 1, 2, 3, 6, 7
CFO_STEP = 16


def pilot_tones(bw):
    half = 17 + 30 * np.arange(N_PILOTS[bw] // 2)
    return np.sort(np.concatenate([-half, half]))


def occupied(bw):
    k = np.arange(-K_MAX[bw], K_MAX[bw] + 1)
    return k[np.abs(k) >= 2]


def read_order(bw, kind, shift):
    """Rows (tone, bin of y[0], bin of y[1] or -1, pilot, pidx) of a read, in output order."""
    n = FFT_SIZE[bw]
    if kind == LTF1:
        # All tones from -(k_max + 16) up, DC included, in ascending pairs
        edge = K_MAX[bw] + CFO_STEP
        tones = np.arange(-edge, edge + 2)
        lower = tones[0::2]
        return [(int(k), int(k % n), int((k + 1) % n), 0, 0) for k in lower]
    offset = CFO_STEP * shift
    if kind in (HDR, DATA):
        pilots = pilot_tones(bw)
        data = np.setdiff1d(occupied(bw), pilots)
        rows = [(int(k), int((k + offset) % n), -1, 1, p) for p, k in enumerate(pilots)]
        rows += [(int(k), int((k + offset) % n), -1, 0, 0) for k in data]
        return rows
    tones = occupied(bw)
    lower = tones[0::2]
    assert np.all(tones[1::2] == lower + 1)
    return [(int(k), int((k + offset) % n), int((k + 1 + offset) % n), 0, 0) for k in lower]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # (bandwidth, CFO shift, n_sym, aborted): every shift at every size, two
    # aborts, and a return to 512 points
    plan = [(0, -1, 2, False), (0, 0, 1, False), (0, 1, 3, True), (0, 1, 2, False),
            (1, 1, 1, False), (1, -1, 2, False), (1, 0, 2, True), (1, 0, 1, False),
            (2, 0, 2, False), (2, 1, 1, False), (2, -1, 2, True), (2, -1, 1, False),
            (0, 0, 2, False)]
    symbols, expected = [], []
    for ppdu, (bw, shift, n_sym, aborted) in enumerate(plan):
        kinds = [(LTF1, 0), (LTF2, 0), (HDR, 0)] + [(MLTF1 + m, 0) for m in range(4)]
        kinds += [(DATA, d) for d in range(n_sym)]
        abort_at = int(rng.integers(1, len(kinds))) if aborted else -1
        if aborted:
            kinds = kinds[:abort_at + 1]
        for index, (kind, dsym) in enumerate(kinds):
            last = int(kind == DATA and dsym == n_sym - 1)
            symbols.append(f"{ppdu} {kind} {dsym} {last} {bw} {shift} {int(index == abort_at)}")
            order = read_order(bw, kind, shift)
            for position, (tone, bin0, bin1, pilot, pidx) in enumerate(order):
                first = int(position == 0)
                final = int(position == len(order) - 1)
                expected.append(f"{ppdu} {kind} {dsym} {tone} {bin0} {bin1} {pilot} {pidx} "
                                f"{first} {final} {int(aborted)}")
    (out / "symbols.txt").write_text("\n".join(symbols) + "\n")
    (out / "expected.txt").write_text("\n".join(expected) + "\n")
    print(f"{len(symbols)} symbols, {len(expected)} reads")


if __name__ == "__main__":
    main()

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
PPDU_NUMBERS = 256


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


def symbol_kinds(n_sym):
    kinds = [(LTF1, 0), (LTF2, 0), (HDR, 0)] + [(MLTF1 + m, 0) for m in range(4)]
    return kinds + [(DATA, d) for d in range(n_sym)]


def wrap_plan(rng, first):
    """PPDUs from number `first` on in which the even numbers are dropped
    until the 8-bit number wraps, twice.

    Each trap PPDU reuses the number of an earlier even PPDU that got its CFO
    verdict, with another shift, so a stale verdict gives the wrong bins. In
    the first wrap the verdict holder ends normally and its entry is freed,
    and the even PPDUs after it are lost before they reach the context table.
    In the second the holder is aborted in its last symbol, and the even PPDUs after
    it take the entry and are aborted during their LTF1, so they never get a
    verdict. The odd PPDUs keep running: most are aborted in their HDR, which
    comes before or after their own verdict, and one in eight runs to the end.
    (sequence number, bandwidth, shift, n_sym, abort index or -1) per PPDU.
    """
    plan = []
    seq = first
    if seq % 2 == 1:
        plan.append((seq, 0, 0, 1, -1))
        seq += 1

    def odd(number):
        shift = int(rng.integers(-1, 2))
        if (number // 2) % 8 == 0:
            return (number, 0, shift, 1, -1)
        return (number, 0, shift, 1, HDR)

    # First wrap: holder freed, later even PPDUs lost in acquisition
    holder = seq
    plan.append((holder, 0, -1, 1, -1))
    for number in range(holder + 1, holder + PPDU_NUMBERS, 2):
        plan.append(odd(number))
    trap = holder + PPDU_NUMBERS
    plan.append((trap, 0, 1, 1, -1))
    plan.append(odd(trap + 1))

    # Second wrap: holder aborted after its verdict, later even PPDUs dropped
    holder = trap + 2
    plan.append((holder, 0, 0, 1, len(symbol_kinds(1)) - 1))
    for number in range(holder + 1, holder + PPDU_NUMBERS - 1, 2):
        plan.append(odd(number))
        plan.append((number + 1, 0, int(rng.integers(-1, 2)), 1, 0))
    plan.append(odd(holder + PPDU_NUMBERS - 1))
    trap = holder + PPDU_NUMBERS
    plan.append((trap, 0, -1, 1, -1))
    return plan


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # (bandwidth, CFO shift, n_sym, aborted): every shift at every size, three
    # aborts, and a return to 512 points
    mixed = [(0, -1, 2, False), (0, 0, 1, False), (0, 1, 3, True), (0, 1, 2, False),
             (1, 1, 1, False), (1, -1, 2, False), (1, 0, 2, True), (1, 0, 1, False),
             (2, 0, 2, False), (2, 1, 1, False), (2, -1, 2, True), (2, -1, 1, False),
             (0, 0, 2, False)]
    plan = []
    for seq, (bw, shift, n_sym, aborted) in enumerate(mixed):
        abort_at = int(rng.integers(1, len(symbol_kinds(n_sym)))) if aborted else -1
        plan.append((seq, bw, shift, n_sym, abort_at))
    plan += wrap_plan(rng, len(mixed))

    # Symbol lines: sequence number, 8-bit number, kind, dsym, tag.last,
    # bandwidth, shift, abort during this symbol, last symbol of the PPDU
    symbols, expected = [], []
    for seq, bw, shift, n_sym, abort_at in plan:
        kinds = symbol_kinds(n_sym)
        if abort_at >= 0:
            kinds = kinds[:abort_at + 1]
        for index, (kind, dsym) in enumerate(kinds):
            last = int(kind == DATA and dsym == n_sym - 1)
            final = int(index == len(kinds) - 1)
            symbols.append(f"{seq} {seq % PPDU_NUMBERS} {kind} {dsym} {last} {bw} {shift} "
                           f"{int(index == abort_at)} {final}")
            order = read_order(bw, kind, shift)
            for position, (tone, bin0, bin1, pilot, pidx) in enumerate(order):
                first = int(position == 0)
                end = int(position == len(order) - 1)
                expected.append(f"{seq} {seq % PPDU_NUMBERS} {kind} {dsym} {tone} {bin0} {bin1} "
                                f"{pilot} {pidx} {first} {end} {int(abort_at >= 0)}")
    (out / "symbols.txt").write_text("\n".join(symbols) + "\n")
    (out / "expected.txt").write_text("\n".join(expected) + "\n")
    print(f"{len(plan)} PPDUs up to number {plan[-1][0]}, {len(symbols)} symbols, "
          f"{len(expected)} reads")


if __name__ == "__main__":
    main()

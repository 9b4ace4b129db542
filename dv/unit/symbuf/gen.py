#!/usr/bin/env python3
"""Symbol list and expected read order of the symbol buffer, from the specification."""
import argparse
from pathlib import Path

import numpy as np

K_MAX = {0: 241, 1: 481, 2: 961}
N_PILOTS = {0: 16, 1: 32, 2: 64}
FFT_SIZE = {0: 512, 1: 1024, 2: 2048}
LTF1, LTF2, HDR, MLTF1, MLTF4, DATA, MID = 0, 1, 2, 3, 6, 7, 8
CFO_STEP = 16
PPDU_NUMBERS = 256
# Header code of the midamble period M, and n_mid per stream count
PERIOD = {0: 0, 1: 16, 2: 32, 3: 64}
N_MID = {1: 1, 2: 2, 3: 4, 4: 4}


def pilot_tones(bw):
    half = 17 + 30 * np.arange(N_PILOTS[bw] // 2)
    return np.sort(np.concatenate([-half, half]))


def occupied(bw):
    k = np.arange(-K_MAX[bw], K_MAX[bw] + 1)
    return k[np.abs(k) >= 2]


def read_order(bw, kind, shift, track=False):
    """Rows (tone, bin of y[0], bin of y[1] or -1, pilot, pidx) of a read, in output order.
    With the channel update on, a DATA symbol's data pass covers every
    occupied tone, and its pilots carry their flag and index again."""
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
        if track and kind == DATA:
            index = {int(k): p for p, k in enumerate(pilots)}
            rows += [(int(k), int((k + offset) % n), -1, int(int(k) in index), index.get(int(k), 0))
                     for k in occupied(bw)]
        else:
            rows += [(int(k), int((k + offset) % n), -1, 0, 0) for k in data]
        return rows
    tones = occupied(bw)
    lower = tones[0::2]
    assert np.all(tones[1::2] == lower + 1)
    return [(int(k), int((k + offset) % n), int((k + 1 + offset) % n), 0, 0) for k in lower]


def symbol_kinds(n_sym, period=0, n_ss=1):
    """(kind, dsym, mid) of each symbol in air order, with the n_mid MID
    symbols of midamble j after data symbol j M - 1 while data follows."""
    kinds = [(LTF1, 0, 0), (LTF2, 0, 0), (HDR, 0, 0)] + [(MLTF1 + m, 0, 0) for m in range(4)]
    m_period = PERIOD[period]
    for d in range(n_sym):
        kinds.append((DATA, d, 0))
        if m_period > 0 and (d + 1) % m_period == 0 and d + 1 < n_sym:
            kinds += [(MID, d + 1, m) for m in range(N_MID[n_ss])]
    return kinds


def mid_gate(kind, dsym, period):
    """Midamble count that a read needs before it starts (the first data
    symbol after midamble j needs j) and the count it needs throughout
    (floor(dsym / M) for data), both 0 where the count does not matter."""
    m_period = PERIOD[period]
    if kind != DATA or m_period == 0:
        return 0, 0
    before = dsym // m_period
    start = before if dsym > 0 and dsym % m_period == 0 else 0
    return start, before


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
    (sequence number, bandwidth, shift, n_sym, abort index or -1, midamble
    period code, n_ss) per PPDU.
    """
    plan = []
    seq = first
    if seq % 2 == 1:
        plan.append((seq, 0, 0, 1, -1, 0, 1))
        seq += 1

    def odd(number):
        shift = int(rng.integers(-1, 2))
        if (number // 2) % 8 == 0:
            return (number, 0, shift, 1, -1, 0, 1)
        return (number, 0, shift, 1, HDR, 0, 1)

    # First wrap: holder freed, later even PPDUs lost in acquisition
    holder = seq
    plan.append((holder, 0, -1, 1, -1, 0, 1))
    for number in range(holder + 1, holder + PPDU_NUMBERS, 2):
        plan.append(odd(number))
    trap = holder + PPDU_NUMBERS
    plan.append((trap, 0, 1, 1, -1, 0, 1))
    plan.append(odd(trap + 1))

    # Second wrap: holder aborted after its verdict, later even PPDUs dropped
    holder = trap + 2
    plan.append((holder, 0, 0, 1, len(symbol_kinds(1)) - 1, 0, 1))
    for number in range(holder + 1, holder + PPDU_NUMBERS - 1, 2):
        plan.append(odd(number))
        plan.append((number + 1, 0, int(rng.integers(-1, 2)), 1, 0, 0, 1))
    plan.append(odd(holder + PPDU_NUMBERS - 1))
    trap = holder + PPDU_NUMBERS
    plan.append((trap, 0, -1, 1, -1, 0, 1))
    return plan


def midamble_plan(first):
    """PPDUs with midambles from sequence number `first` on: n_mid 1, 2 and
    4, every period, n_sym a multiple of M and equal to M, no midambles with
    data past symbol 16, an abort inside a midamble, 1024 and 2048 points.
    Where a data symbol waits for its count, the other entry or the entry's
    previous PPDU has often left a count at least as high. Rows as in
    wrap_plan.
    """
    # (bandwidth, shift, n_sym, period code, n_ss, abort in midamble j or 0).
    # Consecutive PPDUs take the two entries in turn.
    cases = [(0, 0, 97, 1, 1, 0),   # n_mid 1, six midambles
             (0, 1, 81, 1, 2, 0),   # n_mid 2, five, while the other entry holds 6
             (0, -1, 18, 1, 4, 0),  # n_mid 4, after a count of 6 in its own entry
             (0, 0, 33, 2, 2, 0),   # M = 32
             (0, 1, 66, 3, 3, 0),   # M = 64, n_mid 4 at three streams
             (0, -1, 32, 1, 2, 0),  # n_sym a multiple of M, one midamble
             (0, 0, 16, 1, 1, 0),   # n_sym = M, none
             (0, 1, 40, 0, 2, 0),   # no midambles, DATA 16 and 32 not held
             (0, 0, 40, 1, 4, 2),   # aborted in its second midamble, count 1
             (0, -1, 20, 1, 1, 0),  # one midamble
             (1, 1, 34, 1, 4, 0),   # 1024 points, after the aborted count of 1
             (2, 0, 17, 1, 2, 0),   # 2048 points, one midamble
             (0, 0, 3, 0, 1, 0)]    # back to 512 points
    plan = []
    for index, (bw, shift, n_sym, period, n_ss, abort_mid) in enumerate(cases):
        abort_at = -1
        if abort_mid:
            kinds = symbol_kinds(n_sym, period, n_ss)
            mids = [i for i, (kind, dsym, mid) in enumerate(kinds)
                    if kind == MID and dsym == abort_mid * PERIOD[period]]
            abort_at = mids[len(mids) // 2]
        plan.append((first + index, bw, shift, n_sym, abort_at, period, n_ss))
    return plan


def update_rules(dsym, n_sym, period):
    """Whether the read of data symbol dsym is held against the refresh of
    dsym - 1, and whether an update is made from dsym. No update is made from
    the last data symbol or from the last one before a midamble, and the
    symbol after either is not held."""
    m_period = PERIOD[period]
    before_mid = m_period > 0 and (dsym + 1) % m_period == 0 and dsym + 1 < n_sym
    after_mid = m_period > 0 and dsym > 0 and dsym % m_period == 0
    hold = dsym > 0 and not after_mid
    update = dsym < n_sym - 1 and not before_mid
    return int(hold), int(update)


# Channel update cases: (bandwidth, shift, n_sym, period code, n_ss, update
# on, loop latency L, records for symbols without an update, writer pace,
# data symbol with a long stall or -1, data symbol whose write aborts or -1,
# no pauses from the PPDU before it up to its first read)
TRACK_CASES = [
    (0, 0, 6, 0, 1, 1, 351, 0, 1, -1, -1, 0),   # steady flow, paced writer
    (0, 1, 6, 0, 2, 1, 351, 1, 0, 2, -1, 0),    # back to back after a stall
    (0, -1, 5, 0, 1, 0, 351, 0, 0, -1, -1, 0),  # update off between two on
    (0, 0, 40, 1, 1, 1, 351, 0, 0, -1, -1, 0),  # midambles, no records around them
    (0, 1, 34, 1, 2, 1, 351, 1, 0, -1, -1, 0),  # midambles, records with skip set
    (0, 0, 8, 0, 1, 1, 601, 0, 0, -1, -1, 0),   # loop longer than a read
    (0, 0, 6, 0, 1, 1, 1201, 1, 0, -1, 3, 0),   # abort with refresh tones in flight
    (0, -1, 3, 0, 1, 1, 351, 0, 0, -1, -1, 1),  # follows the abort at once
    (1, 1, 4, 0, 4, 1, 351, 0, 0, 1, -1, 0),    # 1024 points after a stall
    (2, 0, 4, 0, 4, 1, 351, 0, 0, 1, -1, 0),    # 2048 points after a stall
    (2, 1, 3, 0, 1, 0, 351, 0, 0, -1, -1, 0),   # 2048 points, update off
    (0, 0, 3, 0, 1, 1, 351, 0, 1, -1, -1, 0),   # back to 512 points
]


def write_track(out):
    """Symbol and read lists of the channel update cases."""
    symbols, expected = [], []
    for seq, case in enumerate(TRACK_CASES):
        bw, shift, n_sym, period, n_ss, enable, latency, skip_records, paced, stall, abort, calm = case
        kinds = symbol_kinds(n_sym, period, n_ss)
        abort_at = -1
        if abort >= 0:
            abort_at = kinds.index((DATA, abort, 0))
            kinds = kinds[:abort_at + 1]
        for index, (kind, dsym, mid) in enumerate(kinds):
            last = int(kind == DATA and dsym == n_sym - 1)
            final = int(index == len(kinds) - 1)
            wait, held = mid_gate(kind, dsym, period)
            track = int(enable and kind == DATA)
            hold, update = update_rules(dsym, n_sym, period) if track else (0, 0)
            symbols.append(f"{seq} {seq % PPDU_NUMBERS} {kind} {dsym} {mid} {last} {bw} {shift} "
                           f"{int(index == abort_at)} {final} {period} {N_MID[n_ss]} {enable} "
                           f"{latency} {skip_records} {paced} {int(kind == DATA and dsym == stall)} "
                           f"{calm} {update}")
            order = read_order(bw, kind, shift, track=bool(track))
            for position, (tone, bin0, bin1, pilot, pidx) in enumerate(order):
                first = int(position == 0)
                end = int(position == len(order) - 1)
                expected.append(f"{seq} {seq % PPDU_NUMBERS} {kind} {dsym} {mid} {tone} {bin0} "
                                f"{bin1} {pilot} {pidx} {first} {end} {int(abort_at >= 0)} "
                                f"{track} {hold}")
    (out / "track_symbols.txt").write_text("\n".join(symbols) + "\n")
    (out / "track_expected.txt").write_text("\n".join(expected) + "\n")
    print(f"update cases: {len(TRACK_CASES)} PPDUs, {len(symbols)} symbols, "
          f"{len(expected)} reads")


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
        plan.append((seq, bw, shift, n_sym, abort_at, 0, 1))
    plan += wrap_plan(rng, len(mixed))
    plan += midamble_plan(plan[-1][0] + 1)

    # Symbol lines: sequence number, 8-bit number, kind, dsym, mid, tag.last,
    # bandwidth, shift, abort during this symbol, last symbol of the PPDU,
    # midamble period code, n_mid, midamble count awaited at the start. Read
    # lines: the symbol's key, tone, bins, flags, whether the PPDU is
    # aborted, and the midamble counts that the read needs at its start and
    # throughout.
    symbols, expected = [], []
    for seq, bw, shift, n_sym, abort_at, period, n_ss in plan:
        kinds = symbol_kinds(n_sym, period, n_ss)
        if abort_at >= 0:
            kinds = kinds[:abort_at + 1]
        for index, (kind, dsym, mid) in enumerate(kinds):
            last = int(kind == DATA and dsym == n_sym - 1)
            final = int(index == len(kinds) - 1)
            wait, held = mid_gate(kind, dsym, period)
            symbols.append(f"{seq} {seq % PPDU_NUMBERS} {kind} {dsym} {mid} {last} {bw} {shift} "
                           f"{int(index == abort_at)} {final} {period} {N_MID[n_ss]} {wait}")
            order = read_order(bw, kind, shift)
            for position, (tone, bin0, bin1, pilot, pidx) in enumerate(order):
                first = int(position == 0)
                end = int(position == len(order) - 1)
                expected.append(f"{seq} {seq % PPDU_NUMBERS} {kind} {dsym} {mid} {tone} {bin0} "
                                f"{bin1} {pilot} {pidx} {first} {end} {int(abort_at >= 0)} "
                                f"{wait} {held}")
    (out / "symbols.txt").write_text("\n".join(symbols) + "\n")
    (out / "expected.txt").write_text("\n".join(expected) + "\n")
    print(f"{len(plan)} PPDUs up to number {plan[-1][0]}, {len(symbols)} symbols, "
          f"{len(expected)} reads")
    write_track(out)


if __name__ == "__main__":
    main()

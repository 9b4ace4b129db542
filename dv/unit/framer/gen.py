#!/usr/bin/env python3
"""Stimulus and expected beats for the LLR framer testbench."""
import argparse
from pathlib import Path

import numpy as np

BEAT_LLRS = 48
DATA_TONES = {0: 464, 1: 928, 2: 1856}
BITS = [1, 2, 4, 6, 8, 10, 12]
KIND_HDR = 2
KIND_DATA = 7


def hexword(values, slots):
    """Soft bits as one hex word, value j in bits 8j+7..8j."""
    word = 0
    for j, v in enumerate(values[:slots]):
        word |= (int(v) & 0xFF) << (8 * j)
    return f"{word:0{slots * 2}x}"


def beats_of(llrs):
    """Split one stream's soft bits for a symbol into beats of 48."""
    out = []
    for start in range(0, len(llrs), BEAT_LLRS):
        chunk = llrs[start:start + BEAT_LLRS]
        out.append((chunk, len(chunk)))
    return out


def tuser(stream, first_beat, last_beat, first_sym, last_sym, abort, ppdu, dsym):
    return (stream | first_beat << 2 | last_beat << 3 | first_sym << 4 | last_sym << 5
            | abort << 6 | ppdu << 7 | dsym << 15)


def keep(count):
    return (1 << count) - 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    # PPDU list: a run at 80 MHz, then short ones at 160 and 320 MHz
    plan = []
    for bw, count in ((0, 14), (1, 3), (2, 2)):
        for _ in range(count):
            n_ss = int(rng.integers(1, 5))
            mod = int(rng.integers(0, 7))
            n_sym = int(rng.integers(1, 4))
            plan.append((bw, n_ss, mod, n_sym))
    # Fixed corner cases: 4 streams of 1024-QAM (tones straddle beats) and 4096-QAM
    plan[1] = (0, 4, 5, 2)
    plan[2] = (0, 4, 6, 2)

    ppdu_lines, tone_lines, llr_lines, hdr_lines = [], [], [], []
    for number, (bw, n_ss, mod, n_sym) in enumerate(plan):
        n_data = DATA_TONES[bw]
        m = BITS[mod]
        total_tones = n_data * (1 + n_sym)

        # Abort point in input tones, or -1: some in the header, some in the data
        choice = rng.random()
        if number in (1, 2) or choice < 0.45:
            abort_tone = -1
        elif number == 3:
            abort_tone = n_data * 2 // 3
        elif choice < 0.6:
            abort_tone = int(rng.integers(0, n_data))
        else:
            abort_tone = int(rng.integers(n_data, total_tones))

        # Header symbol
        hdr = rng.integers(-127, 128, n_data)
        for t in range(n_data):
            llr = np.zeros((4, 12), dtype=int)
            llr[0, 0] = hdr[t]
            tone_lines.append((number, KIND_HDR, 0, 0, int(t == 0), int(t == n_data - 1), 1, llr))
        hdr_beats = beats_of(list(hdr))
        for index, (chunk, count) in enumerate(hdr_beats):
            hdr_lines.append(f"{number} {keep(count):012x} {int(index == len(hdr_beats) - 1)} "
                             f"{hexword(chunk, BEAT_LLRS)}")

        # Data symbols
        n_llr_beats = 0
        for d in range(n_sym):
            llrs = rng.integers(-127, 128, (n_ss, n_data, m))
            for t in range(n_data):
                llr = np.zeros((4, 12), dtype=int)
                llr[:n_ss, :m] = llrs[:, t, :]
                tone_lines.append((number, KIND_DATA, d, int(d == n_sym - 1), int(t == 0),
                                   int(t == n_data - 1), m, llr))
            per_stream = [beats_of(list(llrs[s].reshape(-1))) for s in range(n_ss)]
            n_beats = len(per_stream[0])
            for b in range(n_beats):
                for s in range(n_ss):
                    chunk, count = per_stream[s][b]
                    last_beat = int(b == n_beats - 1)
                    last_sym = int(d == n_sym - 1)
                    user = tuser(s, int(b == 0), last_beat, int(d == 0), last_sym, 0, number & 0xFF, d)
                    tlast = int(last_sym and last_beat and s == n_ss - 1)
                    llr_lines.append(f"{number} {user:06x} {keep(count):012x} {tlast} "
                                     f"{hexword(chunk, BEAT_LLRS)}")
                    n_llr_beats += 1
        ppdu_lines.append(f"{number} {bw} {n_ss - 1} {mod} {n_sym} {abort_tone} "
                          f"{n_llr_beats} {len(hdr_beats)}")

    (out / "ppdus.txt").write_text(f"{len(plan)}\n" + "\n".join(ppdu_lines) + "\n")
    with open(out / "tones.txt", "w") as handle:
        handle.write(f"{len(tone_lines)}\n")
        for number, kind, dsym, tag_last, first, last, n_bits, llr in tone_lines:
            words = "".join(hexword(llr[s], 12) for s in range(3, -1, -1))
            handle.write(f"{number} {kind} {dsym} {tag_last} {first} {last} {n_bits} {words}\n")
    (out / "llr_beats.txt").write_text(f"{len(llr_lines)}\n" + "\n".join(llr_lines) + "\n")
    (out / "hdr_beats.txt").write_text(f"{len(hdr_lines)}\n" + "\n".join(hdr_lines) + "\n")


if __name__ == "__main__":
    main()

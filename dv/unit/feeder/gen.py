#!/usr/bin/env python3
"""Descriptor streams and expected derotated windows for the feeder testbench."""
import argparse
from pathlib import Path

import numpy as np

N_ANT = 4
MASK32 = (1 << 32) - 1
KIND = {"LTF1": 0, "LTF2": 1, "HDR": 2, "MLTF1": 3, "MLTF2": 4, "MLTF3": 5, "MLTF4": 6, "DATA": 7,
        "MID": 8}
N_MID = {1: 1, 2: 2, 3: 4, 4: 4}
CP_DIV = {16: 16, 8: 8, 4: 4}
EXP_FRAC = 16


def ingress_sample(cnt, ant):
    """Ingress buffer content; the testbench computes the same hash."""
    h = (cnt * 2654435761 + ant * 40503 + 12345) & MASK32
    h ^= h >> 13
    h = (h * 0x5BD1E995) & MASK32
    h ^= h >> 15
    re = (h >> 4) & 0xFFF
    im = (h >> 16) & 0xFFF
    re = re - 4096 if re >= 2048 else re
    im = im - 4096 if im >= 2048 else im
    return re, im


def ppdu_windows(n, t0, n_data, cp_div, period=0, n_ss=1):
    """Window starts per the air interface, placed N/64 before each useful part.

    Each window is (kind, dsym, mid, start). MID symbol m of midamble j
    carries dsym j M and mid m.
    """
    back = n // 64
    cp = n // cp_div
    n_mid = N_MID[n_ss]
    wins = [("LTF1", 0, 0, t0 - back), ("LTF2", 0, 0, t0 + n - back),
            ("HDR", 0, 0, t0 + 2 * n + n // 4 - back)]
    for m in range(4):
        wins.append((f"MLTF{m + 1}", 0, 0, t0 + 2 * n + (m + 1) * 5 * n // 4 + n // 4 - back))
    for d in range(n_data):
        before = d // period if period else 0
        wins.append(("DATA", d, 0, t0 + 2 * n + 25 * n // 4 + d * (n + cp) + before * n_mid * 5 * n // 4
                     + cp - back))
        if period and (d + 1) % period == 0 and d + 1 < n_data:
            j = (d + 1) // period
            for m in range(n_mid):
                wins.append(("MID", j * period, m, t0 + 2 * n + 25 * n // 4 + j * period * (n + cp)
                             + ((j - 1) * n_mid + m) * 5 * n // 4 + n // 4 - back))
    return wins


def expected_window(n, start, cfo, offset):
    back = n // 64
    out = np.zeros((n, N_ANT), dtype=complex)
    for i in range(n):
        phase = (cfo * (offset - back + i)) & MASK32
        rot = np.exp(-2j * np.pi * phase / 2**32)
        for a in range(N_ANT):
            re, im = ingress_sample(start + i, a)
            out[i, a] = 8 * (re + 1j * im) * rot
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # (log2n, samples per 9 cycles, backlog, ready drops, bank hold max, PPDUs)
    # A PPDU is (n_data, cp, cfo in Hz, abort at window index or -1), and
    # optionally the midamble period and n_ss.
    cases = [
        (9, 2, False, False, 300, [(2, 8, 1.2e6, -1), (1, 4, -0.9e6, 4)]),
        (9, 2, False, False, 9000, [(3, 16, -0.2e6, -1)]),
        (10, 4, False, True, 9000, [(2, 16, -1.25e6, -1), (2, 8, 0.3e6, 1)]),
        (11, 8, False, True, 2500, [(2, 16, 0.7e6, -1), (1, 4, -1.1e6, 5)]),
        (11, 8, False, False, 9000, [(2, 4, 1.25e6, -1)]),
        (10, 4, True, True, 4000, [(3, 4, 0.5e6, -1)]),
        (11, 8, True, False, 0, [(2, 8, -0.4e6, -1)]),
        # Two midambles of four MID windows, then a midamble of two MID
        # windows with an abort at the second
        (9, 2, False, False, 300, [(33, 16, 0.6e6, -1, 16, 4)]),
        (9, 2, False, True, 300, [(18, 8, -0.7e6, 24, 16, 2)]),
    ]

    lines = [str(len(cases))]
    ppdu_number = 0
    for log2n, rate, backlog, drops, bank_hold, ppdus in cases:
        n = 1 << log2n
        fs = 80e6 * n / 512
        t0 = n + n // 4 + 200
        descs = []
        for n_data, cp_div, cfo_hz, abort_at, *midamble in ppdus:
            cfo = int(round(cfo_hz / fs * 2**32)) & MASK32
            wins = ppdu_windows(n, t0, n_data, cp_div, *midamble)
            for index, (kind, dsym, mid, start) in enumerate(wins):
                offset = start - (t0 - n // 64)
                descs.append({
                    "start": start & MASK32,
                    "cfo": cfo,
                    "ppdu": ppdu_number,
                    "kind": KIND[kind],
                    "dsym": dsym,
                    "mid": mid,
                    "last": int(kind == "DATA" and dsym == n_data - 1),
                    "offset": offset,
                    "abort": int(index == abort_at),
                    "withhold": int(kind == "MLTF4"),
                    "fed": abort_at < 0 or index <= abort_at,
                })
            t0 = wins[-1][3] + n + 700 + int(rng.integers(0, 300))
            ppdu_number += 1
        total = t0 + n
        lines.append(f"{log2n} {rate} {int(backlog)} {int(drops)} {bank_hold} {len(descs)} {total}")
        for d in descs:
            lines.append(
                f"{d['start']} {d['cfo']} {d['ppdu']} {d['kind']} {d['dsym']} {d['mid']} {d['last']} "
                f"{d['offset']} {d['abort']} {d['withhold']} {int(d['fed'])}"
            )
        for d in descs:
            if not d["fed"]:
                continue
            y = np.round(expected_window(n, d["start"], d["cfo"], d["offset"]) * EXP_FRAC)
            for row in y:
                lines.append(" ".join(f"{int(v.real)} {int(v.imag)}" for v in row))

    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / "feeder_cases.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()

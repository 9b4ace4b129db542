#!/usr/bin/env python3
"""PPDU scenarios and expected descriptors and report values for the sequencer testbench."""
import argparse
import math
from pathlib import Path

FFT_N = {0: 512, 1: 1024, 2: 2048}
CP_DIV = {0: 16, 1: 8, 2: 4}
KIND_LTF1, KIND_LTF2, KIND_HDR, KIND_MLTF1, KIND_DATA = 0, 1, 2, 3, 7

# Header outcomes driven by the testbench
OK, CRC, RANGE, TIMEOUT, EXPIRY, OVERFLOW, SIG_LOSS, HELD_OVERFLOW = range(8)


def descriptors(bw, t0, cp, n_sym):
    """Window starts from the air interface table: useful-part start less N/64."""
    n = FFT_N[bw]
    c = n // CP_DIV[cp]
    fields = [(KIND_LTF1, 0, 0), (KIND_LTF2, 0, n), (KIND_HDR, 0, 2 * n + n // 4)]
    for m in range(4):
        fields.append((KIND_MLTF1 + m, 0, 2 * n + (m + 1) * 5 * n // 4 + n // 4))
    for d in range(n_sym):
        fields.append((KIND_DATA, d, 2 * n + 25 * n // 4 + d * (n + c) + c))
    out = []
    for kind, dsym, useful in fields:
        start = (t0 + useful - n // 64) % 2**32
        offset = start - (t0 - n // 64)
        last = int(kind == KIND_DATA and dsym == n_sym - 1)
        out.append((kind, dsym, last, start, offset))
    return out, (t0 + 2 * n + 25 * n // 4 + n_sym * (n + c) - 1) % 2**32


def qdb(x):
    return -math.inf if x <= 0 else 40 * math.log10(x)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # mode, T0, cfo, rssi, n_ss_m1, modulation, cp, n_sym, icfo, sinr (man, exp) per stream
    scenarios = [
        (OK, 20000, 0x0123_4567, 123456, 1, 3, 1, 3, 1, [(0xC00, 5), (0x900, 4), (0, 0), (0, 0)]),
        (TIMEOUT, 80000, 0x0000_1000, 5000, 0, 0, 0, 2, 0, [(0x800, 0)] * 4),
        (EXPIRY, 140000, 0xFFFF_F000, 999, 3, 6, 2, 1, -1,
         [(0xFFF, 8), (0x800, 1), (0x801, 3), (0xAAA, 7)]),
        (CRC, 200000, 0x10, 70000, 0, 1, 0, 4, 0, [(0x800, 0)] * 4),
        (RANGE, 260000, 0x20, 70000, 0, 1, 0, 0, 0, [(0x800, 0)] * 4),
        (OVERFLOW, 320000, 0x30, 1 << 20, 0, 2, 1, 5, 0, [(0x800, 0)] * 4),
        (SIG_LOSS, 380000, 0x40, 1, 0, 2, 1, 5, 0, [(0x800, 0)] * 4),
        (OK, 440000, 0x50, 2**31 + 5, 2, 5, 0, 2, 0, [(0x900, 2), (0xFFF, 20), (0x800, -3), (0, 0)]),
        # Zero power and zero SINR on active streams, whatever the exponent
        (OK, 500000, 0x60, 0, 3, 4, 0, 2, 0, [(0, 31), (0xA00, 6), (0, -32), (0, 12)]),
        # Header verdict held back until the MLTF4 window's samples would be overwritten
        (HELD_OVERFLOW, 560000, 0x70, 4000, 1, 2, 1, 3, 0, [(0x800, 0)] * 4),
    ]
    lines = [str(len(scenarios))]
    desc_lines = []
    for index, (mode, t0, cfo, rssi, n_ss_m1, mod, cp, n_sym, icfo, sinr) in enumerate(scenarios):
        bw = 0
        desc, last = descriptors(bw, t0, cp, n_sym)
        n = FFT_N[bw]
        cfo_total = (cfo + icfo * (2**32 * 16 // n)) % 2**32
        # Exact values in hundredths of a quarter dB; the design must be within 0.25 dB
        rssi_qdb = round(100 * min(max(qdb(rssi), 0), 0xFFFF))
        snr = []
        for s, (man, exp) in enumerate(sinr):
            value = man * 2.0 ** (exp - 11)
            q = 0 if s > n_ss_m1 else round(100 * min(max(qdb(value), 0), 255))
            snr.append(q)
        info = n_ss_m1 | mod << 2 | cp << 5 | n_sym << 7 | (0x1234 << 17)
        sinr_words = " ".join(f"{man} {exp}" for man, exp in sinr)
        snr_words = " ".join(str(q) for q in snr)
        lines.append(f"{index} {mode} {t0} {cfo} {rssi} {info} {icfo} {n_ss_m1} {last} "
                     f"{cfo_total} {rssi_qdb} {snr_words} {sinr_words} {len(desc)}")
        for kind, dsym, last_flag, start, offset in desc:
            desc_lines.append(f"{index} {kind} {dsym} {last_flag} {start} {offset}")
    (out / "scenarios.txt").write_text("\n".join(lines) + "\n")
    (out / "descriptors.txt").write_text(f"{len(desc_lines)}\n" + "\n".join(desc_lines) + "\n")


if __name__ == "__main__":
    main()

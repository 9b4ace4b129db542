#!/usr/bin/env python3
"""PPDU scenarios and expected descriptors and report values for the sequencer testbench."""
import argparse
import math
import os
import sys
from pathlib import Path

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))

from dv.model import air, stimulus  # noqa: E402

FFT_N = {0: 512, 1: 1024, 2: 2048}
BW_MHZ = {0: 80, 1: 160, 2: 320}
CP_DIV = {0: 16, 1: 8, 2: 4}
KIND_LTF1, KIND_LTF2, KIND_HDR, KIND_MLTF1, KIND_DATA, KIND_MID = 0, 1, 2, 3, 7, 8
LDPC = 0x48D
ANT_MASK = 0xF

# Header outcomes driven by the testbench
OK, CRC, RANGE, TIMEOUT, EXPIRY, OVERFLOW, SIG_LOSS, HELD_OVERFLOW = range(8)

# Report reasons of the interface page
REASON_NONE, REASON_OVERFLOW = 0, 4

# Ingress overflow rule: lag limit of a covered sample, and the cycles
# from the lag reaching it to the abort broadcast that the testbench allows
OVERFLOW_LAG = 4080
ABORT_LATENCY = 8

# Roles in the held-and-waiting case: A holds the other entry until the
# framer's done, B is held at the header gate, C is found while B is held
ROLE_A, ROLE_B, ROLE_C = range(3)


def descriptors(bw, t0, cp, n_sym, mid=0, n_ss=1):
    """Windows N/64 before the useful part of each field, positions from the model.

    Returns the descriptors (kind, dsym, mid, last, start, offset) in air
    order and the PPDU's last sample.
    """
    num = air.NUMEROLOGY[BW_MHZ[bw]]
    n = num.n_fft
    period = air.MID_PERIODS[mid]
    fields = [(KIND_LTF1, 0, 0, 0), (KIND_LTF2, 0, 0, n), (KIND_HDR, 0, 0, num.hdr_start())]
    for m in range(4):
        fields.append((KIND_MLTF1 + m, 0, 0, num.mltf_start(m)))
    for d in range(n_sym):
        fields.append((KIND_DATA, d, 0, num.data_start(d, cp, period, n_ss)))
        j = (d + 1) // period if period else 0
        if period and (d + 1) % period == 0 and d + 1 < n_sym:
            for m in range(air.N_MID[n_ss]):
                fields.append((KIND_MID, j * period, m, num.mid_start(j, m, cp, period, n_ss)))
    out = []
    for kind, dsym, m, useful in fields:
        start = (t0 + useful - n // 64) % 2**32
        offset = useful
        last = int(kind == KIND_DATA and dsym == n_sym - 1)
        out.append((kind, dsym, m, last, start, offset))
    return out, (t0 + num.ppdu_end(n_sym, cp, period, n_ss) - 1) % 2**32


def length_limit(bw, cp, mid, n_ss):
    """Largest n_sym that the model's header rule lets through."""
    return max(n for n in range(1, 513) if stimulus.header_in_range(
        {"n_ss": n_ss, "modulation": 1, "cp": cp, "n_sym": n, "mid": mid}, ANT_MASK, BW_MHZ[bw]))


def wait_named(issuer, in_entry, in_acq):
    """Oldest sample the ingress buffer must keep, first case that applies.

    issuer is (state, sample) with state "fresh" before LTF1 is taken,
    "held" from the moment MLTF4 waits at the header gate until the feeder
    takes it, and "fed" otherwise. in_entry and in_acq are the first samples
    of a PPDU waiting in its entry and of the PPDU in the acquisition
    register, or None.
    """
    if issuer is not None and issuer[0] in ("fresh", "held"):
        return issuer[1]
    if in_entry is not None:
        return in_entry
    return in_acq


def held_and_waiting(scenarios, variant, scen_a, scen_b, scen_c):
    """Expected wait counts, aborts and reports of one held-and-waiting run.

    Counts are relative to A's T0. B is found after A's last sample and C
    after B's MLTF4 window starts, so the held window is the oldest sample
    of the three, as the detector's arming rule would otherwise ensure.
    """
    n = FFT_N[0]
    t0 = {ROLE_A: 0}
    _, last_a = descriptors(0, t0[ROLE_A], scenarios[scen_a][6], scenarios[scen_a][7])
    t0[ROLE_B] = last_a + 2000
    desc_b, _ = descriptors(0, t0[ROLE_B], scenarios[scen_b][6], scenarios[scen_b][7])
    held = [start for kind, _, _, _, start, _ in desc_b if kind == KIND_MLTF1 + 3][0]
    t0[ROLE_C] = held + 300
    first_c = t0[ROLE_C] - n // 64
    ingress_start = held + 2000

    lines = [f"variant {variant} {scen_a} {scen_b} {scen_c} "
             f"{t0[ROLE_B]} {t0[ROLE_C]} {ingress_start}"]
    waits = []
    if variant == "release":
        # A's done moves C into its entry; B's verdict lets MLTF4 go, and
        # the window stays held while the feeder has not taken it
        waits.append(("acq", wait_named(("held", held), None, first_c)))
        waits.append(("entry", wait_named(("held", held), first_c, None)))
        waits.append(("offered", wait_named(("held", held), first_c, None)))
        waits.append(("released", wait_named(("fed", None), first_c, None)))
        waits.append(("fed", wait_named(("fed", None), None, None)))
        reports = [(ROLE_A, REASON_NONE), (ROLE_B, REASON_NONE), (ROLE_C, REASON_NONE)]
        aborts = []
    else:
        # No verdict and A's done withheld: the ingress check aborts
        # whichever PPDU the wait count names when its lag reaches the limit
        issuer = ("held", held)
        in_acq = first_c
        waits.append(("acq", wait_named(issuer, None, in_acq)))
        aborts = []
        count = ingress_start
        named = wait_named(issuer, None, in_acq)
        while named is not None:
            if count - named >= OVERFLOW_LAG:
                role = ROLE_B if issuer is not None else ROLE_C
                aborts.append((role, count, count + ABORT_LATENCY))
                if role == ROLE_B:
                    issuer = None
                else:
                    in_acq = None
                named = wait_named(issuer, None, in_acq)
                waits.append((f"abort{len(aborts)}", named))
            count += 1
        reports = [(role, REASON_OVERFLOW) for role, _, _ in aborts] + [(ROLE_A, REASON_NONE)]
    for phase, named in waits:
        lines.append(f"wait {phase} {int(named is not None)} {named if named is not None else 0}")
    for role, low, high in aborts:
        lines.append(f"abort {role} {REASON_OVERFLOW} {low} {high}")
    for role, reason in reports:
        lines.append(f"report {role} {reason}")
    lines.append("end")
    return lines


def training_symbols(bw, cp, n_sym, mid, n_ss):
    """First and last sample, from T0, of every MLTF and MID symbol (CP 1/4 included)."""
    num = air.NUMEROLOGY[BW_MHZ[bw]]
    n = num.n_fft
    period = air.MID_PERIODS[mid]
    useful = [num.mltf_start(m) for m in range(4)]
    for j in range(1, air.midamble_count(n_sym, period) + 1):
        useful += [num.mid_start(j, m, cp, period, n_ss) for m in range(air.N_MID[n_ss])]
    return [(u - n // 4, u + n - 1) for u in useful]


def training_share(end, n, training):
    """Samples of the window of N samples ending at end that lie in MLTF or MID symbols."""
    return sum(max(0, min(end, final) - max(end - n + 1, first) + 1) for first, final in training)


def loss_judged(end, n, last, training):
    """Specification, PPDU cut short: a power window of N samples counts for a
    cut unless more than N/4 of its samples lie in MLTF or MID symbols or it
    ends after the last sample."""
    if end > last:
        return False
    return 4 * training_share(end, n, training) <= n


def loss_runs(index, scenario):
    """Windows below the loss limit reported for one PPDU, one run per window that counts.

    Each run sends, in order, the windows at the edges of the training
    regions that do not count, and then one that does, which must abort the
    PPDU. The run that ends on the last sample also sends the window one past
    it first, and one more run sends the window on the last sample alone.
    """
    _, _, _, _, n_ss_m1, _, cp, n_sym, _, _, bw, mid = scenario
    n = FFT_N[bw]
    n_ss = n_ss_m1 + 1
    _, last = descriptors(bw, 0, cp, n_sym, mid, n_ss)
    training = training_symbols(bw, cp, n_sym, mid, n_ss)
    # Contiguous training symbols form one region
    regions = []
    for first, final in training:
        if regions and regions[-1][1] + 1 == first:
            regions[-1] = (regions[-1][0], final)
        else:
            regions.append((first, final))
    probes = []
    for first, final in regions:
        probes += [first + n // 4 - 1, first + n // 4, first + n // 2,
                   final + 3 * n // 4 - 1, final + 3 * n // 4]
    probes += [last + 1, last]
    runs = []
    for k, end in enumerate(probes):
        if loss_judged(end, n, last, training):
            before = [(e, 0) for e in probes[:k] if not loss_judged(e, n, last, training)]
            runs.append((index, before + [(end, 1)]))
    assert runs[-1][1][-1][0] == last and runs[-1][1][-2] == (last + 1, 0)
    # The window on the last sample alone
    runs.append((index, [(last, 1)]))
    return runs


def cut_run(index, scenario):
    """Windows below the loss limit of a one-stream PPDU whose last data symbol is lost.

    The windows end every N/8 samples, the last one N/8 - 1 samples before
    the last sample, which is the alignment that leaves the most signal in
    it. Every sample before the cut has the RSSI's power, and a window is
    below the limit at LOSS_SHIFT 3 when fewer than N/8 of its samples do.
    The run stops at the first window that counts, which must abort the PPDU.
    """
    _, _, _, _, n_ss_m1, _, cp, n_sym, _, _, bw, mid = scenario
    n = FFT_N[bw]
    _, last = descriptors(bw, 0, cp, n_sym, mid, n_ss_m1 + 1)
    training = training_symbols(bw, cp, n_sym, mid, n_ss_m1 + 1)
    cut = last - (n + n // CP_DIV[cp]) + 1
    windows = []
    for end in range(last - n // 8 + 1, last - 4 * n, -(n // 8)):
        if 8 * max(0, cut - (end - n + 1)) < n:
            windows.insert(0, (end, int(loss_judged(end, n, last, training))))
    counted = [k for k, (_, judged) in enumerate(windows) if judged]
    assert counted, "the lost last symbol is not caught"
    windows = windows[:counted[0] + 1]
    # The case of interest: the window that counts reaches back into the midamble
    assert training_share(windows[-1][0], n, training) > 0
    return [(index, windows)]


def qdb(x):
    return -math.inf if x <= 0 else 40 * math.log10(x)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # mode, T0, cfo, rssi, n_ss_m1, modulation, cp, n_sym, icfo, sinr (man, exp) per stream,
    # then optionally bandwidth code and midamble period code (80 MHz, none)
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

    # Midambles: every stream count and period, n_sym a multiple of M, equal
    # to M and below it, at each size
    sinr = [(0x800, 0)] * 4
    midamble_cases = [
        # bw, cp, n_ss, M code, n_sym
        (0, 0, 1, 1, 48),
        (1, 1, 2, 2, 70),
        (2, 2, 3, 3, 130),
        (2, 0, 4, 1, 33),
        (0, 1, 4, 3, 40),
        (1, 2, 2, 1, 16),
        (0, 2, 1, 3, 128),
        (1, 0, 3, 2, 17),
        (0, 1, 3, 1, 64),
        # Last data symbol right after a midamble, CP 1/16
        (0, 0, 1, 1, 33),
        # No midamble: the rule's entry for M = 0 is n_sym 512 at any CP
        (2, 0, 4, 0, 512),
    ]
    for bw, cp, n_ss, mid, n_sym in midamble_cases:
        scenarios.append((OK, 0, 0x80 + len(scenarios), 5000, n_ss - 1, 1, cp, n_sym, 0, sinr, bw, mid))

    # Length rule at the limit and one past it, at each CP with the largest
    # midamble share (four streams, M = 16), and for two other shares
    for bw, cp, n_ss, mid in [(0, 0, 4, 1), (1, 1, 4, 1), (2, 2, 4, 1), (0, 0, 2, 2), (2, 2, 1, 3)]:
        limit = length_limit(bw, cp, mid, n_ss)
        scenarios.append((OK, 0, 0x90, 5000, n_ss - 1, 1, cp, limit, 0, sinr, bw, mid))
        scenarios.append((RANGE, 0, 0x91, 5000, n_ss - 1, 1, cp, limit + 1, 0, sinr, bw, mid))

    # The air interface page's own example of the rule
    assert length_limit(2, 0, 1, 4) == 399

    lines = [str(len(scenarios))]
    desc_lines = []
    for index, scenario in enumerate(scenarios):
        mode, t0, cfo, rssi, n_ss_m1, mod, cp, n_sym, icfo, sinr = scenario[:10]
        bw, mid = scenario[10:] if len(scenario) > 10 else (0, 0)
        n_ss = n_ss_m1 + 1
        desc, last = descriptors(bw, t0, cp, n_sym, mid, n_ss)
        n = FFT_N[bw]
        in_range = stimulus.header_in_range(
            {"n_ss": n_ss, "modulation": mod, "cp": cp, "n_sym": n_sym, "mid": mid}, ANT_MASK, BW_MHZ[bw])
        assert in_range == (mode != RANGE), f"scenario {index}: header range {in_range} against its mode"
        midambles = air.midamble_count(n_sym, air.MID_PERIODS[mid])
        assert midambles == sum(1 for d in desc if d[0] == KIND_MID) // air.N_MID[n_ss]
        cfo_total = (cfo + icfo * (2**32 * 16 // n)) % 2**32
        # Exact values in hundredths of a quarter dB; the design must be within 0.25 dB
        rssi_qdb = round(100 * min(max(qdb(rssi), 0), 0xFFFF))
        snr = []
        for s, (man, exp) in enumerate(sinr):
            value = man * 2.0 ** (exp - 11)
            q = 0 if s > n_ss_m1 else round(100 * min(max(qdb(value), 0), 255))
            snr.append(q)
        info = n_ss_m1 | mod << 2 | cp << 5 | n_sym << 7 | mid << 17 | LDPC << 19
        sinr_words = " ".join(f"{man} {exp}" for man, exp in sinr)
        snr_words = " ".join(str(q) for q in snr)
        lines.append(f"{index} {mode} {t0} {cfo} {rssi} {info} {icfo} {n_ss_m1} {last} "
                     f"{cfo_total} {rssi_qdb} {snr_words} {sinr_words} {bw} {midambles} {len(desc)}")
        for kind, dsym, m, last_flag, start, offset in desc:
            desc_lines.append(f"{index} {kind} {dsym} {m} {last_flag} {start} {offset}")
    (out / "scenarios.txt").write_text("\n".join(lines) + "\n")
    (out / "descriptors.txt").write_text(f"{len(desc_lines)}\n" + "\n".join(desc_lines) + "\n")

    # A PPDU held at the header gate while a newer one waits for its entry
    held_lines = ["2"]
    held_lines += held_and_waiting(scenarios, "release", 0, 7, 0)
    held_lines += held_and_waiting(scenarios, "overflow", 0, 7, 0)
    (out / "held_wait.txt").write_text("\n".join(held_lines) + "\n")

    # Signal-loss windows around the training of two one-stream PPDUs with
    # midambles at 80 MHz and a four-stream one at 320 MHz, CP 1/16 all
    runs = []
    for index, scenario in enumerate(scenarios):
        if len(scenario) > 10 and scenario[0] == OK and scenario[10:] in ((0, 1), (2, 1)) \
                and scenario[6] == 0 and scenario[7] < 100 and air.midamble_count(
                    scenario[7], air.MID_PERIODS[scenario[11]]) >= 2:
            runs += loss_runs(index, scenario)
    assert {scenarios[i][4] for i, _ in runs} == {0, 3}

    # A one-stream PPDU at CP 1/16 that loses the data symbol after its last midamble
    cut_cases = [i for i, s in enumerate(scenarios) if len(s) > 10 and s[0] == OK and s[4] == 0
                 and s[6] == 0 and s[11] != 0 and s[7] > air.MID_PERIODS[s[11]]
                 and s[7] % air.MID_PERIODS[s[11]] == 1]
    assert cut_cases
    runs += cut_run(cut_cases[0], scenarios[cut_cases[0]])
    loss_lines = [str(len(runs))]
    for index, probes in runs:
        loss_lines.append(f"{index} {len(probes)} " + " ".join(f"{e} {j}" for e, j in probes))
    (out / "loss.txt").write_text("\n".join(loss_lines) + "\n")


if __name__ == "__main__":
    main()

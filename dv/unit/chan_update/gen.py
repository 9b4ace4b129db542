#!/usr/bin/env python3
"""Channel updater vectors: a cycle schedule of bins, tracker tones and settings, and the
refresh records of the model's update."""
import argparse
import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
from dv.model import air, track  # noqa: E402

DEFAULT_Y_DELAY = 258
BW_MHZ = {0: 80, 1: 160, 2: 320}
MOD_CODE = {1: 0, 2: 1, 4: 2, 6: 3, 8: 4, 10: 5, 12: 6}
MID_CODE = {0: 0, 16: 1, 32: 2, 64: 3}
KIND_HDR, KIND_DATA = 2, 7
PASS_HDR, PASS_MIMO, PASS_MID = 0, 1, 2
H_RMS = 3000.0
DRAIN = 40
READ_LAT = 14
RECORD_LAT = 26
RESET_CYCLES = 6


@dataclass
class Ppdu:
    """One PPDU of the schedule. dsyms are the data symbols sent, the last one
    flagged when last is set; drop names why every tone must be dropped."""
    name: str
    bw: int
    m: int
    n_ss: int
    mu: int
    mid: int
    dsyms: list
    last: bool = True
    enable: bool = True
    mask: int = 0xF
    drop: str = ""
    saturate: bool = False
    abort_after: bool = False
    sigma2: list = field(default_factory=list)
    reset_after: int = 0      # reset after this many tones of the first symbol
    no_hrec: bool = False


def mfloat(value):
    """Mini-float (man, exp) nearest to a positive value, (0, 0) for zero."""
    if value <= 0:
        return 0, 0
    exp = int(np.floor(np.log2(value)))
    man = int(round(value * 2.0 ** (11 - exp)))
    if man == 4096:
        man, exp = 2048, exp + 1
    return man, max(-32, min(exp, 31))


class Schedule:
    def __init__(self, rng, y_delay):
        self.rng = rng
        self.y_delay = y_delay
        self.ytone = []
        self.upd = []
        self.events = []
        self.expected = []
        self.next_free = self.y_delay + 64
        self.last_cycle = self.y_delay + 63
        self.parity = int(rng.integers(0, 2))
        self.resume = None
        self.ppdu_number = 0
        self.stats = {"records": 0, "updated": 0, "gated": 0, "symbol_skipped": 0, "dropped": 0,
                      "saturated": 0, "ties": 0, "pilot_updates": 0, "back_to_back": 0, "gaps": 0,
                      "pilot_phases": 0, "lost_in_reset": 0, "offered_in_reset": 0,
                      "pilot_wraps": 0, "worst_bound": 0}

    def event(self, cycle, text):
        self.events.append((cycle, text))

    def next_cycle(self, tone, gap):
        """Cycle of the next tone after gap idle cycles. The tone plus the cycle
        keeps one parity from reset on, as the reader's slots give it."""
        cycle = self.next_free + gap
        if self.parity is None:
            self.parity = (cycle + tone) % 2
        if (cycle + tone) % 2 != self.parity:
            cycle += 1
        if cycle == self.last_cycle + 1:
            self.stats["back_to_back"] += 1
        else:
            self.stats["gaps"] += 1
        self.next_free = cycle + 1
        self.last_cycle = cycle
        return cycle

    def add(self, ppdu):
        rng = self.rng
        number = self.ppdu_number
        self.ppdu_number = (self.ppdu_number + 1) % 256
        entry = number % 2
        bw_mhz = BW_MHZ[ppdu.bw]
        num = air.NUMEROLOGY[bw_mhz]
        occupied = num.occupied
        pilots = list(num.pilots)
        n_pilot = len(pilots)

        # Carrier settings once the previous PPDU has drained and before the
        # first bins of this one, which come the bin delay ahead of its tones
        if self.resume is None:
            self.event(self.last_cycle + DRAIN, f"carrier {ppdu.bw} {ppdu.mask}")
            start = self.last_cycle + self.y_delay + 2 * DRAIN
        else:
            # The first bins come in the first cycle after the reset
            start = self.resume + self.y_delay - 8
            self.resume = None
        ctx_ppdu = number if ppdu.drop != "ppdu" else (number + 2) % 256
        aborted = 1 if ppdu.drop == "aborted" else 0
        valid = 0 if ppdu.drop == "invalid" else 1
        self.event(start, f"ctx {entry} {valid} {ctx_ppdu} {aborted} {ppdu.n_ss - 1} "
                          f"{MOD_CODE[ppdu.m]} {MID_CODE[ppdu.mid]}")
        self.event(start, f"track {entry} {int(ppdu.enable)} {ppdu.mu}")

        # Noise variance: a header pass, which must not count, then the MIMO
        # pass, and a midamble pass between the symbols that sigma2 names
        sigma2 = {}
        current = mfloat(rng.uniform(1.0, 4000.0))
        if ppdu.no_hrec:
            # Reset clears the kept noise variance
            current = (0, 0)
        else:
            self.event(start + 1, f"hrec {number} {PASS_HDR} {mfloat(rng.uniform(1.0, 4000.0))[0]} "
                                  f"{mfloat(rng.uniform(1.0, 4000.0))[1]}")
            self.event(start + 2, f"hrec {number} {PASS_MIMO} {current[0]} {current[1]}")
            # The other entry's PPDU number must not move this one
            other = mfloat(rng.uniform(1.0, 4000.0))
            self.event(start + 3, f"hrec {(number + 1) % 256} {PASS_MIMO} {other[0]} {other[1]}")
        self.next_free = start + 8

        # Channel of the store, inactive columns filled, masked rows zero
        h = (rng.standard_normal((len(occupied), 4, 4)) +
             1j * rng.standard_normal((len(occupied), 4, 4))) * H_RMS / np.sqrt(2.0)
        if ppdu.saturate:
            h = (rng.choice([-1.0, 1.0], h.shape) * rng.uniform(26000, 32767, h.shape) +
                 1j * rng.choice([-1.0, 1.0], h.shape) * rng.uniform(26000, 32767, h.shape))
        h = np.round(h)
        for r in range(4):
            if not (ppdu.mask >> r) & 1:
                h[:, r, :] = 0.0

        kind = KIND_HDR if ppdu.drop == "kind" else KIND_DATA
        for index, dsym in enumerate(ppdu.dsyms):
            last_symbol = ppdu.last and index == len(ppdu.dsyms) - 1
            if index and dsym in ppdu.sigma2:
                # Midamble pass between the symbols, once the previous one has drained
                current = mfloat(rng.uniform(1.0, 4000.0))
                self.event(self.last_cycle + DRAIN - 8, f"hrec {number} {PASS_MID} {current[0]} {current[1]}")
                self.next_free = self.last_cycle + DRAIN
            symbol_skip = (last_symbol or (ppdu.mid and (dsym + 1) % ppdu.mid == 0))
            offset = int(rng.integers(0, 2 ** 21))

            # Pilot phase on the bins' input only, in an idle stretch of the tracker's
            pilot_phase = index == 0 or rng.random() < 0.5
            gap_before = n_pilot + 4 if pilot_phase else 0
            if pilot_phase:
                self.stats["pilot_phases"] += 1
            for t, tone in enumerate(occupied):
                if ppdu.reset_after and index == 0 and t == ppdu.reset_after:
                    self.reset(cycle)
                    return
                is_pilot = tone in pilots
                pidx = pilots.index(tone) if is_pilot else 0
                if t == 0:
                    gap = gap_before
                elif tone == 2:
                    gap = int(rng.integers(0, 4))
                elif rng.random() < 0.15:
                    gap = int(rng.integers(1, 6))
                else:
                    gap = 0
                cycle = self.next_cycle(tone, gap)
                if t == 0 and pilot_phase:
                    base = cycle - gap_before
                    for p, pilot in enumerate(pilots):
                        y = rng.integers(-20000, 20000, 8)
                        pkind = KIND_HDR if index == 0 else kind
                        self.ytone.append((base + p - self.y_delay,
                                           f"1 {p} {pilot} {int(p == 0)} {int(p == n_pilot - 1)} "
                                           f"{number} {pkind} {dsym} {int(last_symbol)} {offset} "
                                           + " ".join(str(v) for v in y)))

                # Decisions, SINR, phase and bins of the tone
                levels_true = np.zeros(4, complex)
                a = 1 if ppdu.m == 1 else ppdu.m // 2
                top = 2 ** a - 1
                for s in range(ppdu.n_ss):
                    if is_pilot:
                        levels_true[s] = air.pilot_values(bw_mhz, dsym + 1, s)[pidx]
                    elif ppdu.m == 1:
                        levels_true[s] = 2 * rng.integers(0, 2) - 1
                    else:
                        levels_true[s] = complex(2 * rng.integers(0, top + 1) - top,
                                                 2 * rng.integers(0, top + 1) - top)
                # On a pilot tone x must not be used, so it carries no decision
                if is_pilot:
                    x = np.array([complex(*rng.integers(-32768, 32768, 2)) for _ in range(4)])
                else:
                    x = self.corrected(levels_true, ppdu, top)
                sinr = self.sinr(ppdu)
                phase = int(rng.integers(-2 ** 15, 2 ** 15))
                man, exp = track.UNIT_FACTOR[1 if is_pilot else ppdu.m]
                c = man * 2.0 ** -exp
                truth = h[t] + (rng.standard_normal((4, 4)) + 1j * rng.standard_normal((4, 4))) * 40.0
                y = truth @ (levels_true * c) * np.exp(-2j * np.pi * phase / 2 ** 16)
                y += (rng.standard_normal(4) + 1j * rng.standard_normal(4)) * 30.0
                if ppdu.saturate or rng.random() < 0.03:
                    y = rng.choice([-1.0, 1.0], 4) * 32767 + 1j * rng.choice([-1.0, 1.0], 4) * 32767
                    y *= rng.uniform(0.5, 1.0, 4)
                y = np.clip(np.round(y.real), -32768, 32767) + 1j * np.clip(np.round(y.imag), -32768, 32767)
                for r in range(4):
                    if not (ppdu.mask >> r) & 1:
                        y[r] = 0.0

                fields = (f"{number} {kind} {dsym} {int(last_symbol)} {offset}")
                self.ytone.append((cycle - self.y_delay,
                                   f"{int(is_pilot)} {pidx} {tone} {int(t == 0)} "
                                   f"{int(t == len(occupied) - 1)} {fields} "
                                   + " ".join(f"{int(v.real)} {int(v.imag)}" for v in y)))
                self.upd.append((cycle,
                                 f"{int(t == 0)} {int(t == len(occupied) - 1)} {int(is_pilot)} {pidx} "
                                 f"{tone} {fields} "
                                 + " ".join(f"{int(v.real)} {int(v.imag)}" for v in x) + " "
                                 + " ".join(f"{mm} {ee}" for mm, ee in sinr) + f" {phase} "
                                 + " ".join(f"{int(v.real)} {int(v.imag)}" for v in h[t].reshape(-1))))

                if ppdu.drop or not ppdu.enable:
                    self.stats["dropped"] += 1
                    continue

                # Model of the record
                levels = track.tone_levels(x, ppdu.m, ppdu.n_ss,
                                           levels_true if is_pilot else None)
                gate = (not is_pilot) and track.gated(sinr, ppdu.m, ppdu.n_ss)
                skip = bool(symbol_skip or gate)
                if skip:
                    new, bound = h[t].copy(), np.zeros((4, 4), dtype=np.int64)
                else:
                    new, bound, saturated = track.refresh_tone(h[t], y, levels, phase, ppdu.mu,
                                                               1 if is_pilot else ppdu.m)
                    self.stats["saturated"] += saturated
                    self.stats["updated"] += 1
                    self.stats["pilot_updates"] += int(is_pilot)
                    self.stats["pilot_wraps"] += int(is_pilot and dsym + ppdu.n_ss >= 127)
                    self.stats["worst_bound"] = max(self.stats["worst_bound"], int(bound.max()))
                    h[t] = new
                self.stats["records"] += 1
                self.stats["gated"] += int(gate and not symbol_skip)
                self.stats["symbol_skipped"] += int(symbol_skip)
                self.expected.append(
                    f"{cycle} 1 {cycle + RECORD_LAT} {int(skip)} {int(gate and not symbol_skip)} {number} {dsym} "
                    f"{ppdu.n_ss - 1} {tone} {current[0]} {current[1]} "
                    + " ".join(f"{int(v.real)} {int(v.imag)}" for v in new.reshape(-1)) + " "
                    + " ".join(str(int(v)) for v in bound.reshape(-1)))
            if ppdu.abort_after and last_symbol:
                self.event(self.last_cycle + 1, f"ctx {entry} 1 {ctx_ppdu} 1 {ppdu.n_ss - 1} "
                                                f"{MOD_CODE[ppdu.m]} {MID_CODE[ppdu.mid]}")

    def reset(self, last):
        """Reset a few cycles after the tone at cycle last. Records and reads
        due by the cycle the reset is driven in still come, later ones never.
        Afterwards the tones keep a new parity, and the first bins come in the
        first cycle after the reset."""
        at = last + 5
        self.event(at, f"reset {RESET_CYCLES}")

        # Tones offered while the reset is on must not be taken
        for cycle in range(at + 1, at + RESET_CYCLES):
            self.upd.append((cycle, self.upd[-1][1]))
            self.ytone.append((cycle, self.ytone[-1][1]))
            self.stats["offered_in_reset"] += 1
        kept = []
        for line in self.expected:
            fields = line.split()
            cycle = int(fields[0])
            if cycle + RECORD_LAT <= at:
                kept.append(line)
            elif cycle + READ_LAT <= at:
                # Read, then lost in flight: no record, busy until the reset
                kept.append(" ".join([fields[0], "0", str(at)] + fields[3:]))
                self.stats["lost_in_reset"] += 1
        self.expected = kept
        self.stats["records"] = sum(1 for line in kept if line.split()[1] == "1")
        self.resume = at + RESET_CYCLES
        self.last_cycle = self.resume + self.y_delay
        self.next_free = self.resume + self.y_delay
        self.parity = None

    def corrected(self, levels, ppdu, top):
        """Q8 tones around the levels: noise, exact boundaries, values past the outer
        level and garbage on the inactive streams."""
        rng = self.rng
        x = np.zeros(4, complex)
        for s in range(4):
            if s >= ppdu.n_ss:
                x[s] = complex(*rng.integers(-32768, 32768, 2))
                continue
            value = levels[s] * 256 + (rng.standard_normal() + 1j * rng.standard_normal()) * 60.0
            draw = rng.random()
            if draw < 0.05:
                # A decision boundary exactly, which goes to the upper level
                boundary = 512 * int(rng.integers(-(top // 2) - 1, top // 2 + 2))
                value = complex(boundary, value.imag)
                if ppdu.m > 1 and rng.random() < 0.5:
                    value = complex(value.real, 512 * int(rng.integers(-(top // 2) - 1, top // 2 + 2)))
                self.stats["ties"] += 1
            elif draw < 0.08:
                value = complex(*rng.choice([-1, 1], 2) * rng.integers(256 * top, 32768, 2))
            x[s] = complex(np.clip(np.round(value.real), -32768, 32767),
                           np.clip(np.round(value.imag), -32768, 32767))
        return x

    def sinr(self, ppdu):
        """Per-stream SINR around the gate, with exact thresholds, zeros and low inactive streams."""
        rng = self.rng
        threshold = track.GATE_MFLOAT[ppdu.m]
        out = []
        for s in range(4):
            draw = rng.random()
            if s >= ppdu.n_ss:
                out.append((0, 0) if draw < 0.5 else mfloat(rng.uniform(0.01, 1.0)))
            elif draw < 0.04:
                out.append(threshold)
            elif draw < 0.07:
                out.append((threshold[0] - 1, threshold[1]))
            elif draw < 0.08:
                out.append((0, 0))
            elif draw < 0.12:
                out.append(mfloat(track.mfloat_value(*threshold) * 10 ** (-rng.uniform(0, 20) / 10)))
            else:
                out.append(mfloat(track.mfloat_value(*threshold) * 10 ** (rng.uniform(0, 20) / 10)))
        return out


SHORT = ("qpsk_mid16", "qam16_mu15", "hdr_kind", "saturate", "reset", "after_reset")


def plan(short=False):
    """Every modulation, 1 to 4 streams, mu 0 and 15, the three grids, the skipped
    symbols, saturation, masked antennas, the drop rules and pilot sequences
    past 127 symbols; or a few of them."""
    ppdus = [
        Ppdu("bpsk", 0, 1, 1, 4, 0, [0, 1, 2]),
        Ppdu("qpsk_mid16", 0, 2, 2, 0, 16, [14, 15, 16], last=False, sigma2=[16]),
        Ppdu("qam16_mu15", 0, 4, 3, 15, 32, [30, 31, 32, 33]),
        Ppdu("qam64", 0, 6, 4, 3, 64, [62, 63, 64], last=False, sigma2=[64]),
        Ppdu("qam256_mask", 0, 8, 4, 4, 0, [5, 6], last=False, mask=0b1011),
        Ppdu("disabled", 0, 6, 2, 4, 0, [0, 1], enable=False),
        Ppdu("qam1024", 0, 10, 2, 5, 0, [0, 1]),
        Ppdu("aborted", 0, 4, 2, 4, 0, [0], drop="aborted"),
        Ppdu("qam4096", 0, 12, 4, 4, 16, [0, 1]),
        Ppdu("hdr_kind", 0, 1, 1, 4, 0, [0], drop="kind"),
        Ppdu("saturate", 0, 2, 4, 0, 0, [0, 1], last=False, saturate=True),
        Ppdu("other_ppdu", 0, 4, 1, 4, 0, [0], drop="ppdu"),
        Ppdu("abort_in_flight", 0, 6, 3, 2, 0, [7, 8], abort_after=True),
        Ppdu("invalid", 0, 4, 1, 4, 0, [0], drop="invalid"),
        Ppdu("grid_160", 1, 6, 1, 1, 0, [3, 4], last=False, mask=0b0101),
        Ppdu("grid_320", 2, 4, 4, 6, 32, [30, 31]),
        Ppdu("qam16_mu0", 0, 4, 3, 0, 0, [2, 3], last=False),
        Ppdu("reset", 0, 6, 2, 3, 0, [4, 5], reset_after=200),
        Ppdu("after_reset", 0, 6, 2, 3, 0, [0, 1], no_hrec=True),
        # Pilot sequence indices past 127 with four streams. Symbols 254, 381
        # and 508 put stream 3 on index 4 after the wrap, where a missed wrap
        # (index 3) gives the other sign.
        Ppdu("pilot_wrap", 0, 4, 4, 4, 0, [126, 127, 254, 381, 508], last=False),
    ]
    return [ppdu for ppdu in ppdus if not short or ppdu.name in SHORT]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--y-delay", type=int, default=DEFAULT_Y_DELAY,
                        help="delay from the bins to the tracker's tone")
    parser.add_argument("--short", action="store_true", help="a few PPDUs only")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    schedule = Schedule(rng, args.y_delay)
    for ppdu in plan(args.short):
        schedule.add(ppdu)
    end = schedule.last_cycle + 2 * DRAIN

    def lines(items):
        return "".join(f"{cycle} {text}\n" for cycle, text in sorted(items, key=lambda item: item[0]))

    with open(os.path.join(out, "ytone.txt"), "w") as f:
        f.write(lines(schedule.ytone))
    with open(os.path.join(out, "upd.txt"), "w") as f:
        f.write(lines(schedule.upd))
    with open(os.path.join(out, "events.txt"), "w") as f:
        f.write(lines(schedule.events))
    with open(os.path.join(out, "expected.txt"), "w") as f:
        f.write("".join(line + "\n" for line in schedule.expected))
    with open(os.path.join(out, "end.txt"), "w") as f:
        f.write(f"{end} {args.y_delay}\n")

    stats = schedule.stats
    print(" ".join(f"{k} {v}" for k, v in stats.items()))
    needed = ["gated", "symbol_skipped", "dropped", "saturated", "ties", "pilot_updates",
              "back_to_back", "gaps", "pilot_phases", "lost_in_reset", "offered_in_reset"]
    if not args.short:
        needed.append("pilot_wraps")
    for name in needed:
        if stats[name] == 0:
            raise SystemExit(f"the vectors have no case of {name}")


if __name__ == "__main__":
    main()

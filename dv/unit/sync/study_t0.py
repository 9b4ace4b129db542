#!/usr/bin/env python3
"""T0 of the whole golden model against the true first path, and the interference its error costs."""
import argparse
import os
import sys
import time
from multiprocessing import Pool

# One BLAS thread per process, because the pool already fills the cores
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
from dv.model import air, channel, rx, tx  # noqa: E402
from dv.tests.cases.long_channel import drift, spread_limit  # noqa: E402

BANDWIDTHS = (80, 160, 320)
MASKS = (0x1, 0x3, 0xF)
SNRS_DB = (10.0, 35.0)
PREAMBLE_DBFS = -22.0
# 1 dB of EVM loss on top of the model's -26.5 dB at 35 dB
LOSS_DB = -32.4
CP_CODES = {"1/16": 0, "1/8": 1, "1/4": 2}


def sparse(delays, powers):
    profile = np.zeros(delays[-1] + 1)
    profile[list(delays)] = powers
    return profile


def channels(bw):
    """Name, data CP and tap power profile of each channel."""
    scale = bw // 80
    cp4 = spread_limit(bw, "1/4")
    delays = (0, 40 * scale, 112 * scale)
    rows = [(f"three paths 0/{delays[1]}/{delays[2]}", "1/4", sparse(delays, (0.3, 1.0, 0.3)))]
    for cp in CP_CODES:
        taps = spread_limit(bw, cp) + 1
        rows.append((f"{taps} equal taps", cp, np.ones(taps)))
    rows.append(("4 taps, 1 dB decay", "1/16", channel.tap_powers(4, "exponential", 1.0)))
    rows.append((f"1/3 at 0, 2/3 at {cp4}", "1/4", sparse((0, cp4), (1.0, 2.0))))
    return rows


def interference(error, delays, shares, n_fft, cp_len):
    """Power leaked into a data symbol: each path beyond the clean range by delta costs its share
    times 2 min(N, delta) / N."""
    tau = delays - error
    backoff = n_fft // 64
    beyond = np.maximum(0, -backoff - tau) + np.maximum(0, tau - (cp_len - backoff))
    return float(np.sum(shares * 2.0 * np.minimum(n_fft, beyond) / n_fft))


def inside_budget(error, delays, n_fft, cp_len, worst_drift):
    """Every path clean with the worst drift taken off both ends of the range."""
    tau = delays - error
    backoff = n_fft // 64
    return bool(np.all((tau >= -backoff + worst_drift) & (tau <= cp_len - backoff - worst_drift)))


def sidelobes(bw):
    """Largest sidelobe in dB, and its lag, of the primary, second and lesser metric of a clean
    single path, more than 2 labels from the peak within the rule's starts and window (ahead of
    the peak, and anywhere)."""
    num = air.NUMEROLOGY[bw]
    n_fft = num.n_fft
    width = rx.FT_ENERGY_WINDOW[bw]
    ltf = rx.ltf_symbol(num)
    samples = np.concatenate([np.zeros(n_fft), ltf[-n_fft // 4:], ltf, ltf, np.zeros(2 * n_fft)])
    primary, second, _ = rx.timing_references(num, 0.0)[0]
    metric = np.abs(rx.convolve_valid(samples, np.conj(primary[::-1])))
    metric2 = np.zeros_like(metric)
    metric2[:-rx.ref2_offset(num)] = np.abs(rx.convolve_valid(samples, np.conj(second[::-1])))[
        rx.ref2_offset(num):]
    peak = 2 * n_fft + n_fft // 4
    lags = np.arange(-width + 1, n_fft // 16 + width)
    lags = lags[np.abs(lags) > 2]
    row = []
    for values in (metric, metric2, np.minimum(metric, metric2)):
        level = 20.0 * np.log10(values[peak + lags] / values[peak])
        for chosen in (lags < 0, lags == lags):
            best = int(np.argmax(np.where(chosen, level, -np.inf)))
            row.append((level[best], lags[best]))
    return row


def cell(job):
    """PPDUs through one channel and SNR, each received at every antenna count."""
    seed, bw, index, snr_db, count = job
    name, cp, profile = channels(bw)[index]
    num = air.NUMEROLOGY[bw]
    rng = np.random.default_rng([seed, bw, index, int(snr_db)])
    delays = np.flatnonzero(profile)
    rows = {mask: [] for mask in MASKS}
    for _ in range(count):
        ppdu = tx.build(bw, modulation=air.MOD_NAMES["qam16"], cp=CP_CODES[cp], n_sym=1,
                        seed=int(rng.integers(1 << 30)))
        taps = channel.rayleigh_taps(rng, profile=profile)
        samples, truths, _ = channel.front_end([ppdu], rng, [taps], [0.0], lead_us=3.0,
                                               tail_us=4.0, snr_db=snr_db,
                                               preamble_dbfs=PREAMBLE_DBFS)
        for mask in MASKS:
            results = rx.receive(samples, bw, {"ant_mask": mask})
            if not results:
                rows[mask].append(None)
                continue
            error = results[0].t0 - truths[0]["t0"]
            power = np.sum(np.abs(taps[rx.active({"ant_mask": mask}), 0, :]) ** 2, axis=0)
            shares = power[delays] / np.sum(power)
            leak = interference(error, delays, shares, num.n_fft, num.cp_len(CP_CODES[cp]))
            budget = inside_budget(error, delays, num.n_fft, num.cp_len(CP_CODES[cp]),
                                   drift(bw, cp))
            rows[mask].append((error, leak, budget, shares[0] if error > num.backoff else 0.0))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ppdus", type=int, default=20, help="PPDUs per channel and SNR")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    begin = time.time()

    jobs = [(args.seed, bw, index, snr, args.ppdus)
            for bw in BANDWIDTHS for index in range(len(channels(bw))) for snr in SNRS_DB]
    with Pool(args.jobs) as pool:
        cells = pool.map(cell, jobs, 1)

    print("Largest sidelobe of a clean single path at integer delay, no CFO, more than 2 labels "
          "from the peak")
    print("within the starts and window of the T0 rule, in dB of the peak (lag in labels), ahead "
          "of the peak and anywhere")
    print("  MHz metric          ahead     anywhere")
    for bw in BANDWIDTHS:
        row = sidelobes(bw)
        for index, name in enumerate(("primary", "second", "lesser")):
            (ahead, ahead_lag), (top, top_lag) = row[2 * index:2 * index + 2]
            print(f"  {bw:3d} {name:<8} {ahead:6.1f} ({ahead_lag:4d}) {top:6.1f} ({top_lag:4d})")
    print()
    print(f"T0 of rx.receive less the true first path, seed {args.seed}, preamble at "
          f"{PREAMBLE_DBFS:.0f} dBFS, no CFO, no sampling offset")
    print("one 16-QAM stream, Rayleigh taps independent per antenna pair; leak: interference "
          "of the paths")
    print("outside -N/64 <= tau <= CP - N/64 into a data symbol of the channel's CP, "
          f"> {LOSS_DB} dB counted;")
    print("out: some path outside that range less the worst drift at both ends; lost: no PPDU "
          "received;")
    print("skipped: largest share of the power on the first path among the PPDUs whose T0 lies "
          "more than N/64 after it")
    print()
    print(f"  {'MHz channel':<30} {'CP':<4} {'SNR':>3} A PPDUs lost   min    med   max"
          "  leak  out  worst leak (dB)  skipped")
    for (_, bw, index, snr, _), rows in zip(jobs, cells):
        name, cp, _ = channels(bw)[index]
        for mask in MASKS:
            seen = [row for row in rows[mask] if row is not None]
            label = f"  {bw:3d} {name:<26} {cp:<4} {snr:3.0f} {bin(mask).count('1')} {len(rows[mask]):5d}"
            if not seen:
                print(f"{label} all lost")
                continue
            errors = [row[0] for row in seen]
            leaks = [row[1] for row in seen]
            loud = sum(leak > 10.0 ** (LOSS_DB / 10.0) for leak in leaks)
            worst = f"{10.0 * np.log10(max(leaks)):6.1f}" if max(leaks) > 0.0 else "  none"
            print(f"{label} {len(rows[mask]) - len(seen):4d} {min(errors):5d} "
                  f"{np.median(errors):6.1f} {max(errors):5d} {loud:5d} "
                  f"{sum(not row[2] for row in seen):4d}  {worst:>15}  "
                  f"{max(row[3] for row in seen):7.3f}")
    print()
    print(f"Run time {time.time() - begin:.0f} s on {args.jobs} processes")


if __name__ == "__main__":
    main()

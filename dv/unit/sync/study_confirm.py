#!/usr/bin/env python3
"""Fine timing's confirmation on dense channels, lone STFs, noise and tones, in the golden model."""
import argparse
import os
import sys
import time
from dataclasses import replace
from multiprocessing import Pool

# One BLAS thread per process, because the pool already fills the cores
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
from dv.model import air, channel, rx, tx  # noqa: E402

BANDWIDTHS = (80, 160, 320)
CP_CODES = (0, 1, 2)
CP_NAMES = {0: "1/16", 1: "1/8", 2: "1/4"}
MASKS = (0x1, 0x3, 0x7, 0xF)
SNRS_DB = (3.0, 6.0, 10.0, 20.0, 30.0)
PREAMBLE_DBFS = -22.0
NOISE_LSB = 0.5

# Delay-spread limit in samples (specification, operating limits)
DELAY_LIMIT = {(80, 0): 18, (160, 0): 36, (320, 0): 73,
               (80, 1): 50, (160, 1): 100, (320, 1): 200,
               (80, 2): 113, (160, 2): 226, (320, 2): 453}

# Release 1.0.3's confirmation: ratio 3/4 to 4/3 and q[p] >= 6 F
OLD_BAND = (0.75, 4.0 / 3.0)
OLD_FLOORS = 6
BAND = (0.5, 2.0)

LONE_SNRS_DB = (3.0, 6.0, 10.0, 20.0)
TONES = (5.0, 37.0, 100.5)
TONE_DBFS = -22.0
TONE_SNRS_DB = (30.0, 20.0, 10.0)
RANDOM_SNRS_DB = (10.0, 20.0)
DETECTOR_NOISE_DBFS = -40.0
DETECTOR_CHUNK = 1 << 20


def search(samples, num, options, detected, coarse, run_end):
    """The metric and the peak that fine timing follows.

    This repeats the search of rx.fine_timing, whose verdict every caller checks against the
    new rule played on this metric.
    """
    n_fft = num.n_fft
    ants = rx.active(options)
    first = detected
    window_end = detected + options["ft_window"] * n_fft // 64
    if run_end is not None and run_end + 3 * n_fft // 32 < window_end:
        first = run_end + 3 * n_fft // 32
    last = (window_end + n_fft + n_fft // 16 + rx.FT_ENERGY_WINDOW[num.bw_mhz] + n_fft // 128
            + rx.ref2_offset(num) + rx.FT_TAPS)
    best = None
    for reference, _, _ in rx.timing_references(num, coarse):
        metric = np.sum(np.abs(rx.correlations(samples[:, :last], reference, ants)), axis=0)
        peak = first + int(np.argmax(metric[first:window_end]))
        if best is None or metric[peak] > best[0][best[1]]:
            best = (metric, peak)
    return best


def in_band(metric, peak, n_fft, band):
    return band[0] * metric[peak] <= metric[peak + n_fft] <= band[1] * metric[peak]


def floor_ratio(square, floor):
    """q[p] / F, infinite on a zero floor."""
    return square / floor if floor > 0.0 else np.inf


def level_margin(metric, peak, num, n_active, power):
    """q[p] 2^(2 sh) N / (512 A P), at least 1 to pass the level test."""
    shift = max(0, int(metric[peak]).bit_length() - 16)
    square = (int(metric[peak]) >> shift) ** 2
    return (square << (2 * shift)) * num.n_fft / (rx.FT_LEVEL_SCALE * n_active * max(power, 1.0))


def judge(samples, num, options, found):
    """Verdicts of one detection: new rule, ratio band alone, band and level test without the
    floor test, old rule, and the peak's figures."""
    detected, coarse, run_end, power = found
    metric, peak = search(samples, num, options, detected, coarse, run_end)
    n_fft = num.n_fft
    live = metric[peak] > 0.0
    band = live and in_band(metric, peak, n_fft, BAND)
    loud = rx.peak_loud(metric, peak, num, len(rx.active(options)), power)
    square = rx.scaled_square(metric, peak)
    floor = rx.metric_floor(square, peak, n_fft)
    clear = square[peak] >= rx.FT_CLEAR_FLOORS * floor
    new = band and loud and clear
    old = live and in_band(metric, peak, n_fft, OLD_BAND) and square[peak] >= OLD_FLOORS * floor
    model = rx.fine_timing(samples, num, options, detected, coarse, run_end, power) is not None
    if model != new:
        raise SystemExit(f"study and golden model disagree on a detection at {detected}")
    return {"peak": peak, "new": new, "band": band, "old": old, "no_floor": band and loud,
            "band_floor": band and clear, "floors": floor_ratio(square[peak], floor),
            "margin": level_margin(metric, peak, num, len(rx.active(options)), power),
            "ratio": metric[peak + n_fft] / metric[peak] if live else 0.0}


def seeded(seed, *key):
    return np.random.default_rng([seed, *key])


# Part a: PPDUs on dense channels
def dense_cell(job):
    """PPDUs on equal Rayleigh taps at the delay-spread limit, judged at every antenna count."""
    seed, bw, cp, snr_db, count, extra = job
    rng = seeded(seed, 1, bw, cp, int(snr_db * 10), extra.get("key", 0))
    num = air.NUMEROLOGY[bw]
    masks = extra.get("masks", MASKS)
    taps_count = extra.get("taps", DELAY_LIMIT[bw, cp] + 1)
    profile = extra.get("profile", "uniform")
    front = dict(snr_db=snr_db, preamble_dbfs=extra.get("dbfs", PREAMBLE_DBFS),
                 dead=extra.get("dead", ()))
    rows = {mask: [] for mask in masks}
    for index in range(count):
        ppdu = tx.build(bw, n_sym=1, cp=cp, seed=int(rng.integers(1 << 30)))
        taps = channel.rayleigh_taps(rng, taps_count, profile)
        cfo = extra.get("cfo_hz", 0.0) * (1 if index % 2 == 0 else extra.get("cfo_sign", 1))
        samples, truths, _ = channel.front_end([ppdu], rng, [taps], [0.0], lead_us=3.0,
                                               tail_us=4.0, cfo_hz=cfo, **front)
        for mask in masks:
            options = dict(rx.DEFAULT_OPTIONS, ant_mask=mask)
            found = rx.detect(samples, num, options, 0)
            if found is None:
                rows[mask].append(None)
                continue
            verdict = judge(samples, num, options, found)
            verdict["far"] = abs(verdict["peak"] - truths[0]["t0"]) > num.n_fft // 4
            rows[mask].append(verdict)
    return rows


def summarize(verdicts):
    """Counts over the detections, margin, floors and ratio over those whose peak lies in the
    channel."""
    seen = [v for v in verdicts if v is not None]
    near = [v for v in seen if not v["far"]]
    return {"count": len(verdicts), "det": len(seen),
            "new": sum(v["new"] for v in seen), "old": sum(v["old"] for v in seen),
            "band": sum(v["band"] for v in seen),
            "floor_lost": sum(v["no_floor"] and not v["new"] for v in seen),
            "far": sum(v["far"] for v in seen),
            "far_new": sum(v["far"] and v["new"] for v in seen),
            "margin": min((v["margin"] for v in near), default=np.nan),
            "floors": min((v["floors"] for v in near if v["no_floor"]), default=np.nan),
            "low": min((v["ratio"] for v in near), default=np.nan),
            "high": max((v["ratio"] for v in near), default=np.nan)}


def dense_line(label, row):
    return (f"  {label} {row['det']:4d}/{row['count']:<4d} {row['new']:4d} {row['old']:4d} "
            f"{row['band']:4d} {row['floor_lost']:4d} {row['far']:4d} {row['far_new']:4d} "
            f"{row['margin']:7.2f} {row['floors']:6.2f} {row['low']:5.2f} {row['high']:5.2f}")


DENSE_HEADER = ("  {:<{}} det/run  new  old band  flr  far  f+n  margin    q/F  rmin  rmax")


# Part b: lone STFs
def lone_cell(job):
    """Lone STFs on one phase-only tap, the noise running on after them."""
    seed, bw, snr_db, count, masks = job
    rng = seeded(seed, 2, bw, int(snr_db * 10) if snr_db is not None else 999)
    num = air.NUMEROLOGY[bw]
    n_fft = num.n_fft
    rows = {mask: [] for mask in masks}
    for _ in range(count):
        ppdu = tx.build(bw, n_sym=1, seed=int(rng.integers(1 << 30)))
        stf = np.zeros((4, 5 * n_fft), complex)
        stf[:, :n_fft] = ppdu.waveform[:, :n_fft]
        taps = channel.rayleigh_taps(rng, 1, fading="phase")
        received = channel.apply_taps(stf, taps)[:, :5 * n_fft]
        clean = np.concatenate([np.zeros((4, n_fft)), received], axis=1)
        stf_power = np.mean(np.abs(received[:, :n_fft]) ** 2)
        if snr_db is None:
            gain = channel.level_gain(stf_power, rng.uniform(-28.0, -16.0))
            variance = NOISE_LSB ** 2
        else:
            gain = channel.level_gain(stf_power, PREAMBLE_DBFS)
            variance = gain ** 2 * stf_power / 10.0 ** (snr_db / 10.0)
        noisy = clean * gain + channel.awgn(rng, clean.shape, variance)
        samples, _ = channel.quantize(noisy, 1.0)
        for mask in masks:
            options = dict(rx.DEFAULT_OPTIONS, ant_mask=mask)
            found = rx.detect(samples, num, options, 0)
            rows[mask].append(None if found is None else judge(samples, num, options, found))
    return rows


def lone_line(label, verdicts):
    """Counts over the detections, and the largest level margin and q[p] / F in the band."""
    seen = [v for v in verdicts if v is not None]
    top = max((v["margin"] for v in seen if v["band"]), default=np.nan)
    floors = max((v["floors"] for v in seen if v["band"]), default=np.nan)
    counts = [sum(v[key] for v in seen) for key in ("new", "band", "no_floor", "band_floor", "old")]
    return (f"  {label} {len(seen):4d}/{len(verdicts):<4d} "
            + " ".join(f"{count:4d}" for count in counts) + f" {top:10.3g} {floors:6.2f}")


# Part c: noise alone
def noise_cell(job):
    """Windows of noise at 0.5 LSB rms, each judged at its strongest label.

    The level test is played against P of the N/16 samples before the window, as if the
    detector had fired on the noise there.
    """
    seed, bw, antennas, windows = job
    rng = seeded(seed, 3, bw, antennas)
    num = air.NUMEROLOGY[bw]
    n_fft = num.n_fft
    width = rx.DEFAULT_OPTIONS["ft_window"] * n_fft // 64
    lag = n_fft // 16
    ants = list(range(antennas))
    length = windows * 2 * n_fft + 3 * n_fft
    noise = channel.awgn(rng, (4, length), NOISE_LSB ** 2)
    noise[antennas:] = 0.0
    samples = np.rint(noise.real) + 1j * np.rint(noise.imag)
    reference = rx.timing_references(num, rng.uniform(-7.0, 7.0) / n_fft)[0][0]
    metric = np.sum(np.abs(rx.correlations(samples, reference, ants)), axis=0)
    energy = np.concatenate([[0.0], np.cumsum(np.sum(np.abs(samples[ants]) ** 2, axis=0))])
    band = old_band = old = loud = clear = confirmed = 0
    floors = np.nan
    for start in range(lag, lag + windows * 2 * n_fft, 2 * n_fft):
        peak = start + int(np.argmax(metric[start:start + width]))
        if metric[peak] <= 0.0:
            continue
        local = metric[peak:peak + n_fft + 1]
        square = rx.scaled_square(local, 0)
        floor = rx.metric_floor(square, 0, n_fft)
        power = energy[start] - energy[start - lag]
        in_new = in_band(local, 0, n_fft, BAND)
        in_old = in_band(local, 0, n_fft, OLD_BAND)
        is_loud = rx.peak_loud(local, 0, num, antennas, power)
        is_clear = square[0] >= rx.FT_CLEAR_FLOORS * floor
        band += in_new
        old_band += in_old
        old += in_old and square[0] >= OLD_FLOORS * floor
        loud += in_new and is_loud
        clear += in_new and is_clear
        confirmed += in_new and is_loud and is_clear
        if in_new:
            floors = np.fmax(floors, floor_ratio(square[0], floor))
    return band, loud, clear, confirmed, floors, old_band, old


def detector_cell(job):
    """Detections and confirmations of the packet detector on white noise, in chunks."""
    seed, bw, dbfs, samples_count, masks = job
    rng = seeded(seed, 4, bw, int(-dbfs))
    num = air.NUMEROLOGY[bw]
    variance = channel.FULL_SCALE ** 2 * 10.0 ** (dbfs / 10.0)
    counts = {mask: [0, 0] for mask in masks}
    for _ in range(0, samples_count, DETECTOR_CHUNK):
        samples, _ = channel.quantize(channel.awgn(rng, (4, DETECTOR_CHUNK), variance), 1.0)
        for mask in masks:
            options = dict(rx.DEFAULT_OPTIONS, ant_mask=mask)
            position = 0
            while True:
                found = rx.detect(samples, num, options, position)
                if found is None:
                    break
                counts[mask][0] += 1
                counts[mask][1] += rx.fine_timing(samples, num, options, *found) is not None
                detected, _, run_end, _ = found
                position = run_end if run_end is not None else detected + num.n_fft // 16
    return counts


# Part d: a continuous tone
def tone_cell(job):
    """One complex sinusoid on every antenna at a random phase, above white noise."""
    seed, bw, tone, snr_db, trials, masks = job
    rng = seeded(seed, 5, bw, int(tone * 2), int(snr_db))
    num = air.NUMEROLOGY[bw]
    n_fft = num.n_fft
    length = 6 * n_fft
    amplitude = channel.FULL_SCALE * 10.0 ** (TONE_DBFS / 20.0)
    variance = amplitude ** 2 / 10.0 ** (snr_db / 10.0)
    turn = np.exp(2j * np.pi * tone / n_fft * np.arange(length))
    rows = {mask: [] for mask in masks}
    for _ in range(trials):
        phases = np.exp(2j * np.pi * rng.random(4))[:, None]
        noisy = amplitude * phases * turn[None, :] + channel.awgn(rng, (4, length), variance)
        samples, _ = channel.quantize(noisy, 1.0)
        for mask in masks:
            options = dict(rx.DEFAULT_OPTIONS, ant_mask=mask)
            found = rx.detect(samples, num, options, 0)
            rows[mask].append(None if found is None else judge(samples, num, options, found))
    return rows


def tone_line(label, verdicts):
    seen = [v for v in verdicts if v is not None]
    margins = [v["margin"] for v in seen]
    ratios = [v["ratio"] for v in seen]
    floors = [v["floors"] for v in seen]
    return (f"  {label} {len(seen):3d}/{len(verdicts):<3d} {sum(v['new'] for v in seen):3d} "
            f"{sum(v['band'] for v in seen):4d} {sum(v['no_floor'] for v in seen):4d} "
            f"{sum(v['old'] for v in seen):3d} "
            f"{min(margins, default=np.nan):6.2f} {max(margins, default=np.nan):6.2f} "
            f"{min(ratios, default=np.nan):5.2f} {max(ratios, default=np.nan):5.2f} "
            f"{max(floors, default=np.nan):6.2f}")


# Part e: the STF followed by a random signal at full power
def random_cell(job):
    """A one-stream STF followed by complex Gaussian samples at its power on the same chain, on a
    flat channel (one phase-only tap) or on equal Rayleigh taps at the CP 1/4 limit."""
    seed, bw, dense, snr_db, count, masks = job
    rng = seeded(seed, 6, bw, int(dense), int(snr_db))
    num = air.NUMEROLOGY[bw]
    n_fft = num.n_fft
    rows = {mask: [] for mask in masks}
    for _ in range(count):
        ppdu = tx.build(bw, n_sym=1, cp=2, seed=int(rng.integers(1 << 30)))
        waveform = ppdu.waveform.copy()
        stf_power = np.mean(np.abs(waveform[0, :n_fft]) ** 2)
        waveform[:, n_fft:] = 0.0
        waveform[0, n_fft:] = channel.awgn(rng, waveform.shape[1] - n_fft, stf_power)
        if dense:
            taps = channel.rayleigh_taps(rng, DELAY_LIMIT[bw, 2] + 1, "uniform")
        else:
            taps = channel.rayleigh_taps(rng, 1, fading="phase")
        samples, _, _ = channel.front_end([replace(ppdu, waveform=waveform)], rng, [taps], [0.0],
                                          lead_us=3.0, tail_us=4.0, snr_db=snr_db,
                                          preamble_dbfs=PREAMBLE_DBFS)
        for mask in masks:
            options = dict(rx.DEFAULT_OPTIONS, ant_mask=mask)
            found = rx.detect(samples, num, options, 0)
            rows[mask].append(None if found is None else judge(samples, num, options, found))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ppdus", type=int, default=800,
                        help="dense-channel PPDUs per cell at 80 MHz, halved per doubling")
    parser.add_argument("--extra", type=int, default=96,
                        help="PPDUs per dead-antenna and CFO-wrap row at 80 MHz")
    parser.add_argument("--lone", type=int, default=400, help="lone STFs per cell at 80 MHz")
    parser.add_argument("--windows", type=int, default=4000, help="noise windows at 80 MHz")
    parser.add_argument("--noise-samples", type=int, default=16 << 20,
                        help="white-noise samples for the packet detector at 80 MHz")
    parser.add_argument("--tone-trials", type=int, default=32)
    parser.add_argument("--random", type=int, default=200,
                        help="STFs followed by a random signal per cell at 80 MHz")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    begin = time.time()
    seed = args.seed

    def scaled(count, bw, least=1):
        return max(least, count * 80 // bw)

    dense_jobs = [(seed, bw, cp, snr, scaled(args.ppdus, bw, 4), {})
                  for bw in BANDWIDTHS for cp in CP_CODES for snr in SNRS_DB]
    extra_rows = []
    for bw in BANDWIDTHS:
        for snr in (3.0, 10.0, 30.0):
            extra_rows.append((f"dead antenna 3, CP 1/4 limit, {bw:3d} MHz, {snr:2.0f} dB",
                               (seed, bw, 2, snr, scaled(args.extra, bw, 4),
                                dict(dead=(3,), masks=(0xF,), key=1))))
        for snr in (3.0, 10.0, 30.0):
            label = f"CFO +-1.25 MHz, CP 1/4 limit, -30 dBFS, {bw:3d} MHz, {snr:2.0f} dB"
            extra_rows.append((label,
                               (seed, bw, 2, snr, scaled(args.extra, bw, 4),
                                dict(cfo_hz=1.25e6, cfo_sign=-1, dbfs=-30.0, masks=(0xF,),
                                     key=2))))
    extra_rows.append(("dead antenna 3, 8 exponential taps, 80 MHz, 10 dB",
                       (seed, 80, 2, 10.0, args.extra,
                        dict(dead=(3,), masks=(0xF,), taps=8, profile="exponential", key=3))))
    extra_rows.append(("CFO 1.25 MHz, 4 exponential taps, -30 dBFS, 320 MHz, 10 dB",
                       (seed, 320, 2, 10.0, scaled(args.extra, 320, 4),
                        dict(cfo_hz=1.25e6, dbfs=-30.0, masks=(0xF,), taps=4,
                             profile="exponential", key=4))))
    lone_jobs = [(seed, bw, None, scaled(60, bw), (0xF,)) for bw in BANDWIDTHS]
    lone_jobs += [(seed, bw, snr, scaled(args.lone, bw, 4), (0x1, 0xF))
                  for bw in BANDWIDTHS for snr in LONE_SNRS_DB]
    noise_jobs = [(seed, bw, antennas, scaled(args.windows, bw))
                  for bw in BANDWIDTHS for antennas in (1, 2, 3, 4)]
    detector_jobs = [(seed, 80, DETECTOR_NOISE_DBFS, args.noise_samples, (0x1, 0xF))]
    tone_jobs = [(seed, bw, tone, snr, args.tone_trials, (0x1, 0xF))
                 for bw in BANDWIDTHS for tone in TONES for snr in TONE_SNRS_DB]
    random_jobs = [(seed, bw, dense, snr, scaled(args.random, bw, 4), (0x1, 0xF))
                   for bw in BANDWIDTHS for dense in (False, True) for snr in RANDOM_SNRS_DB]

    with Pool(args.jobs) as pool:
        dense = pool.map_async(dense_cell, dense_jobs + [job for _, job in extra_rows], 1)
        lone = pool.map_async(lone_cell, lone_jobs, 1)
        noise = pool.map_async(noise_cell, noise_jobs, 1)
        detector = pool.map_async(detector_cell, detector_jobs, 1)
        tones = pool.map_async(tone_cell, tone_jobs, 1)
        randoms = pool.map_async(random_cell, random_jobs, 1)
        dense, lone, noise, detector, tones, randoms = (dense.get(), lone.get(), noise.get(),
                                                        detector.get(), tones.get(),
                                                        randoms.get())

    print(f"Fine timing's confirmation in the golden model, seed {seed}")
    print("new: 2 m[p+N] >= m[p], m[p+N] <= 2 m[p], q[p] 2^(2sh) N >= 512 A P and q[p] >= 2 F")
    print("old: 3/4 m[p] <= m[p+N] <= 4/3 m[p] and q[p] >= 6 F; band: the new ratio band alone;")
    print("b+l: the ratio band and the level test without the floor test; q/F: q[p] / F")
    print()
    print(f"a) PPDUs on equal Rayleigh taps at the delay-spread limit of their CP, preamble at "
          f"{PREAMBLE_DBFS:.0f} dBFS per antenna")
    print("   det/run: detected of those sent; new, old, band: confirmed of those detected; flr: "
          "b+l but")
    print("   not new (lost by the floor test alone); far: peak more than N/4 from T0; f+n: far "
          "and")
    print("   confirmed by the new rule; margin: smallest q[p] 2^(2sh) N / (512 A P); q/F: "
          "smallest q[p] / F")
    print("   of the b+l peaks; rmin, rmax: smallest and largest m[p+N] / m[p]; margin, q/F and "
          "ratios")
    print("   over the peaks within N/4 of T0")
    label_width = 24
    lowest = {}
    least_floors = []
    lost_loud = []
    for index, (_, bw, cp, snr, _, _) in enumerate(dense_jobs):
        if cp == CP_CODES[0] and snr == SNRS_DB[0]:
            print()
            print(DENSE_HEADER.format("MHz CP    taps A SNR", label_width))
        for mask in MASKS:
            row = summarize(dense[index][mask])
            antennas = bin(mask).count("1")
            label = (f"{bw:3d} {CP_NAMES[cp]:<4s} {DELAY_LIMIT[bw, cp] + 1:4d}  {antennas} "
                     f"{snr:2.0f} dB")
            print(dense_line(f"{label:<{label_width}}", row))
            lowest.setdefault((antennas, bw, cp), []).append((snr, row["new"] == row["det"]))
            least_floors.append((row["floors"], label))
            if snr >= 10.0 and row["new"] < row["det"]:
                lost_loud.append((row["det"] - row["new"], row["floor_lost"], label))
    print()
    print("   Dead antenna and CFO wrap, four active antennas (the wrap alternates +1.25 and "
          "-1.25 MHz)")
    print(DENSE_HEADER.format("", 58))
    for offset, (label, _) in enumerate(extra_rows):
        row = summarize(dense[len(dense_jobs) + offset][0xF])
        print(dense_line(f"{label:<58}", row))
        least_floors.append((row["floors"], label))
    print()
    smallest = min((entry for entry in least_floors if not np.isnan(entry[0])), default=None)
    if smallest is not None:
        print(f"   Smallest q[p] / F of a b+l peak within N/4 of T0 in a): {smallest[0]:.2f} "
              f"({smallest[1].strip()})")
    print("   Detected PPDUs not confirmed by the new rule at 10 dB and above, in the main table: "
          f"{sum(entry[0] for entry in lost_loud)}, of them lost by the floor test alone: "
          f"{sum(entry[1] for entry in lost_loud)}")
    for lost, floor_lost, label in lost_loud:
        print(f"     {label}: {lost} ({floor_lost} by the floor test alone)")
    print()
    print("   Lowest SNR from which every detected PPDU is confirmed by the new rule (dB)")
    print("   A " + " ".join(f"{bw:3d}/{CP_NAMES[cp]:<4s}" for bw in BANDWIDTHS
                             for cp in CP_CODES))
    for antennas in (1, 2, 3, 4):
        cells = []
        for bw in BANDWIDTHS:
            for cp in CP_CODES:
                good = None
                for snr, full in sorted(lowest[antennas, bw, cp], reverse=True):
                    if not full:
                        break
                    good = snr
                cells.append(f"{good:8.0f}" if good is not None else f"{'none':>8s}")
        print(f"   {antennas} " + " ".join(cells))

    print()
    print("b) Lone STFs on one phase-only tap, noise running on after them")
    print("   det/run: detected of those sent; new, band, b+l, b+f, old: confirmed of those "
          "detected,")
    print("   b+f by the ratio band and the floor test; top margin and q/F: largest "
          "q[p] 2^(2sh) N / (512 A P)")
    print("   and q[p] / F among those in the ratio band")
    print(f"  {'':<38} det/run  new band  b+l  b+f  old top margin    q/F")
    for index, (_, bw, snr, _, masks) in enumerate(lone_jobs):
        for mask in masks:
            antennas = bin(mask).count("1")
            if snr is None:
                label = f"{bw:3d} MHz, -28 to -16 dBFS, 0.5 LSB, A {antennas}"
            else:
                label = f"{bw:3d} MHz, -22 dBFS, STF SNR {snr:2.0f} dB, A {antennas}"
            print(lone_line(f"{label:<38}", lone[index][mask]))
    print("   STF SNR: mean STF sample power over the noise variance per sample")

    print()
    print(f"c) Windows of noise alone at {NOISE_LSB} LSB rms, judged at the strongest label of "
          "each window")
    print("   band: in the new ratio band; +level: also passes the level test against the "
          "noise's own P;")
    print("   +floor: in the band and q[p] >= 2 F; new: all three; q/F: largest q[p] / F in the "
          "band;")
    print("   old band: in 3/4 to 4/3; old: release 1.0.3's rule")
    print("  MHz A windows   band  +level  +floor    new    q/F  old band  old")
    for index, (_, bw, antennas, windows) in enumerate(noise_jobs):
        band, loud, clear, confirmed, floors, old_band, old = noise[index]
        print(f"  {bw:3d} {antennas} {windows:7d} {band:6d} {loud:7d} {clear:7d} {confirmed:6d} "
              f"{floors:6.2f} {old_band:9d} {old:4d}")
    print("   A detection on noise alone would take P from the noise itself, so the level test "
          "cannot")
    print("   reject such a window. The packet detector on white noise above its power floor:")
    for index, (_, bw, dbfs, count, masks) in enumerate(detector_jobs):
        chunks = -(-count // DETECTOR_CHUNK)
        for mask in masks:
            detections, confirmed = detector[index][mask]
            print(f"  {bw:3d} MHz, {dbfs:.0f} dBFS, A {bin(mask).count('1')}: "
                  f"{detections} detections ({confirmed} confirmed) in {chunks * DETECTOR_CHUNK} "
                  "samples")

    print()
    print(f"d) One tone on every antenna at {TONE_DBFS:.0f} dBFS above white noise, random phase "
          "per antenna")
    print("   det/run: detected of the trials; new, band, b+l, old: confirmed of those detected;")
    print("   margin: smallest and largest level margin; ratio: smallest and largest "
          "m[p+N] / m[p];")
    print("   q/F: largest q[p] / F")
    print(f"  {'':<31} det/run new band  b+l old   margin       ratio        q/F")
    for index, (_, bw, tone, snr, _, masks) in enumerate(tone_jobs):
        for mask in masks:
            label = f"{bw:3d} MHz tone {tone:5.1f} {snr:2.0f} dB A {bin(mask).count('1')}"
            print(tone_line(f"{label:<31}", tones[index][mask]))

    print()
    print(f"e) A one-stream STF followed by complex Gaussian samples at its power, preamble at "
          f"{PREAMBLE_DBFS:.0f} dBFS")
    print("   per antenna; flat: one phase-only tap; dense: equal Rayleigh taps at the CP 1/4 "
          "limit; SNR per tone")
    print("   det/run: detected of those sent; new, band, b+l, b+f, old: confirmed of those "
          "detected;")
    print("   top margin and q/F: largest level margin and q[p] / F among those in the ratio band")
    print(f"  {'':<38} det/run  new band  b+l  b+f  old top margin    q/F")
    for index, (_, bw, dense_channel, snr, _, masks) in enumerate(random_jobs):
        for mask in masks:
            shape = f"{DELAY_LIMIT[bw, 2] + 1} taps" if dense_channel else "flat"
            label = f"{bw:3d} MHz, {snr:2.0f} dB, A {bin(mask).count('1')}, {shape}"
            print(lone_line(f"{label:<38}", randoms[index][mask]))

    print()
    print(f"Run time {time.time() - begin:.0f} s on {args.jobs} processes")


if __name__ == "__main__":
    main()

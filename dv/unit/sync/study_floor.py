#!/usr/bin/env python3
"""Confirmation of fine timing with and without the peak's floor test, from the golden model."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
from dv.model import air, channel, rx, tx  # noqa: E402

NOISE_LSB = 0.5
UNIFORM_LIMIT = {80: 19, 160: 37, 320: 74}


def clear_ratio(metric, peak, num):
    """q[p] / F of the rule, and whether the second label lies within 3/4 and 4/3."""
    metric = metric[peak:peak + num.n_fft + 1]
    square = rx.scaled_square(metric, 0)
    floor = rx.metric_floor(square, 0, num.n_fft)
    second = metric[num.n_fft]
    peak = 0
    ratio_ok = 0.75 * metric[peak] <= second <= 4.0 / 3.0 * metric[peak]
    return square[peak] / max(floor, 1.0), ratio_ok


def search(samples, num, options, det, coarse, run_end):
    """The peak that the specification's search follows, its metric and its ratio."""
    n_fft = num.n_fft
    ants = rx.active(options)
    first = det
    window_end = det + options["ft_window"] * n_fft // 64
    if run_end is not None and run_end + 3 * n_fft // 32 < window_end:
        first = run_end + 3 * n_fft // 32
    last = window_end + n_fft + rx.FT_ENERGY_WINDOW[num.bw_mhz] + rx.FT_TAPS
    best = None
    for reference, _ in rx.timing_references(num, coarse):
        metric = np.sum(np.abs(rx.correlations(samples[:, :last], reference, ants)), axis=0)
        peak = first + int(np.argmax(metric[first:window_end]))
        if best is None or metric[peak] > best[0][best[1]]:
            best = (metric, peak)
    return best


def noise_windows(rng, bw, antennas, windows):
    """Windows of noise alone at 0.5 LSB rms: rates of the old and the new confirmation."""
    num = air.NUMEROLOGY[bw]
    n_fft = num.n_fft
    width = rx.DEFAULT_OPTIONS["ft_window"] * n_fft // 64
    ants = list(range(antennas))
    length = windows * 2 * n_fft + 2 * n_fft
    noise = channel.awgn(rng, (4, length), NOISE_LSB ** 2)
    noise[antennas:] = 0.0
    samples = np.rint(noise.real) + 1j * np.rint(noise.imag)
    reference, _ = rx.timing_references(num, rng.uniform(-7.0, 7.0) / n_fft)[0]
    metric = np.sum(np.abs(rx.correlations(samples, reference, ants)), axis=0)
    old = new = 0
    for start in range(0, windows * 2 * n_fft, 2 * n_fft):
        peak = start + int(np.argmax(metric[start:start + width]))
        ratio, ratio_ok = clear_ratio(metric, peak, num)
        old += ratio_ok
        new += ratio_ok and ratio >= rx.FT_CLEAR_FLOORS
    return old, new


def lone_stfs(rng, bw, count):
    """Lone STFs at -28 to -16 dBFS followed by noise: (detections, old and new confirmations)."""
    num = air.NUMEROLOGY[bw]
    n_fft = num.n_fft
    options = dict(rx.DEFAULT_OPTIONS)
    detections = old = new = 0
    for _ in range(count):
        ppdu = tx.build(bw, n_sym=1, seed=int(rng.integers(1 << 30)))
        stf = np.zeros((4, 5 * n_fft), complex)
        stf[:, :n_fft] = ppdu.waveform[:, :n_fft]
        taps = channel.rayleigh_taps(rng, 1, fading="phase")
        received = channel.apply_taps(stf, taps)[:, :5 * n_fft]
        lead = n_fft
        clean = np.concatenate([np.zeros((4, lead)), received], axis=1)
        level = rng.uniform(-28.0, -16.0)
        gain = channel.level_gain(np.mean(np.abs(received[:, :n_fft]) ** 2), level)
        noisy = clean * gain + channel.awgn(rng, clean.shape, NOISE_LSB ** 2)
        samples, _ = channel.quantize(noisy, 1.0)
        found = rx.detect(samples, num, options, 0)
        if found is None:
            continue
        detections += 1
        metric, peak = search(samples, num, options, *found)
        ratio, ratio_ok = clear_ratio(metric, peak, num)
        old += ratio_ok
        new += ratio_ok and ratio >= rx.FT_CLEAR_FLOORS
    return detections, old, new


def true_ppdus(rng, bw, mask, snr_db, count, **front):
    """PPDUs on uniform channels at the CP 1/16 delay-spread limit: (confirmed by the old rule,
    confirmed by the new rule, smallest q[p] / F)."""
    num = air.NUMEROLOGY[bw]
    options = dict(rx.DEFAULT_OPTIONS, ant_mask=mask)
    old = new = 0
    smallest = np.inf
    n_taps = front.pop("taps", UNIFORM_LIMIT[bw])
    profile = front.pop("profile", "uniform")
    for _ in range(count):
        ppdu = tx.build(bw, n_sym=1, seed=int(rng.integers(1 << 30)))
        taps = channel.rayleigh_taps(rng, n_taps, profile)
        samples, truths, _ = channel.front_end([ppdu], rng, [taps], [2.0], lead_us=3.0,
                                               tail_us=4.0, snr_db=snr_db, **front)
        found = rx.detect(samples, num, options, 0)
        if found is None:
            continue
        metric, peak = search(samples, num, options, *found)
        if abs(peak - truths[0]["t0"]) > num.n_fft // 4:
            continue
        ratio, ratio_ok = clear_ratio(metric, peak, num)
        old += ratio_ok
        new += ratio_ok and ratio >= rx.FT_CLEAR_FLOORS
        if ratio_ok:
            smallest = min(smallest, ratio)
    return old, new, smallest


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--windows", type=int, default=4000, help="noise windows at 80 MHz")
    parser.add_argument("--lone", type=int, default=60, help="lone STFs")
    parser.add_argument("--ppdus", type=int, default=12, help="PPDUs per channel and SNR")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    print(f"Noise alone ({NOISE_LSB} LSB rms), confirmed windows without and with q[p] >= "
          f"{rx.FT_CLEAR_FLOORS} F")
    for bw in (80, 160, 320):
        windows = args.windows * 80 // bw
        for antennas in (1, 2, 3, 4):
            old, new = noise_windows(rng, bw, antennas, windows)
            print(f"  {bw:3d} MHz {antennas} antennas: {old:4d} and {new:3d} of {windows}")

    print("Lone STFs at -28 to -16 dBFS, four antennas: detected, confirmed without and with")
    for bw in (80, 160, 320):
        detections, old, new = lone_stfs(rng, bw, args.lone * 80 // bw)
        print(f"  {bw:3d} MHz: {detections} detected, {old} and {new} confirmed")

    print("PPDUs on uniform channels at the CP 1/16 limit: confirmed without and with, "
          "smallest q[p] / F")
    for bw in (80, 160, 320):
        count = max(3, args.ppdus * 80 // bw)
        for mask in (0x1, 0x3, 0x7, 0xF):
            for snr_db in (3.0, 35.0):
                old, new, smallest = true_ppdus(rng, bw, mask, snr_db, count)
                print(f"  {bw:3d} MHz mask {mask:X} {snr_db:2.0f} dB: {old:2d} and {new:2d} of "
                      f"{count}, {smallest:6.1f}")
    for name, bw, extra in (("114 equal taps (CP 1/4 limit), 35 dB", 80,
                             dict(taps=114, profile="uniform")),
                            ("dead antenna 3, 8 taps, 10 dB", 80,
                             dict(taps=8, profile="exponential", dead=(3,))),
                            ("CFO 1.25 MHz, 4 taps, 10 dB, -30 dBFS", 320,
                             dict(taps=4, profile="exponential", cfo_hz=1.25e6, level_dbfs=-30.0))):
        snr_db = 35.0 if "35 dB" in name else 10.0
        old, new, smallest = true_ppdus(rng, bw, 0xF, snr_db, 6, **extra)
        print(f"  {bw:3d} MHz {name}: {old} and {new} of 6, {smallest:6.1f}")


if __name__ == "__main__":
    main()

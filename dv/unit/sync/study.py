#!/usr/bin/env python3
"""T0 of the fine-timing energy rule on random channels, from the unit's golden model."""
import argparse

import numpy as np

import model

# name, bandwidth, tap delays, tap powers, fading ("rayleigh" or "phase"), CFO near the wrap,
# data CP as a fraction of N
EXPONENTIAL16 = list(10 ** (-np.arange(16) / 10))
SCENARIOS = [
    ("two_path_2048", 2, [0, 60], [1 / 3, 1.0], "phase", False, 16),
    ("uniform19_512", 0, list(range(19)), [1.0] * 19, "rayleigh", False, 16),
    ("rayleigh16_512", 0, list(range(16)), EXPONENTIAL16, "rayleigh", False, 16),
    ("rayleigh16_1024", 1, list(range(16)), EXPONENTIAL16, "rayleigh", False, 16),
    ("rayleigh16_2048", 2, list(range(16)), EXPONENTIAL16, "rayleigh", False, 16),
    ("flat_2048", 2, [0], [1.0], "rayleigh", False, 16),
    ("wrap_flat_512", 0, [0], [1.0], "rayleigh", True, 16),
    ("wrap_rayleigh16_2048", 2, list(range(16)), EXPONENTIAL16, "rayleigh", True, 16),
    ("three_path_cp4_512", 0, [0, 40, 112], [0.3, 1.0, 0.3], "rayleigh", False, 4),
]
SNRS = (30.0, 40.0)
DRIFT = {(0, 16): 6, (1, 16): 12, (2, 16): 23, (0, 4): 7, (1, 4): 14, (2, 4): 27}
SINC_HALF = 8


def receive(bw, delays, powers, fading, cfo_tones, snr_db, rng):
    """Four antennas of guard, two LTF copies and a random tail, with a random fractional delay."""
    n_fft, k_max = model.MODES[bw]
    ltf = model.unit_power(model.to_time(model.ltf_freq(n_fft, k_max)))
    noise_like = (rng.standard_normal(n_fft) + 1j * rng.standard_normal(n_fft)) / np.sqrt(2)
    tx = np.concatenate([noise_like, ltf[-n_fft // 4:], ltf, ltf, noise_like])
    t0 = n_fft + n_fft // 4
    # A sampling offset of 20 ppm stretches the two LTF copies by less than a tenth of a
    # sample, which the random fractional delay covers.
    frac = rng.random()
    kernel_pos = np.arange(-SINC_HALF, SINC_HALF + 1)
    window = np.hanning(2 * SINC_HALF + 3)[1:-1]
    power = np.asarray(powers) / np.sum(powers)
    length = len(tx) + max(delays) + 2 * SINC_HALF + 1
    rx = np.zeros((length, 4), dtype=complex)
    for a in range(4):
        for delay, share in zip(delays, power):
            if fading == "rayleigh":
                gain = (rng.standard_normal() + 1j * rng.standard_normal()) * np.sqrt(share / 2)
            else:
                gain = np.exp(2j * np.pi * rng.random()) * np.sqrt(share)
            for k, h in zip(kernel_pos, np.sinc(kernel_pos - frac) * window):
                start = delay + k + SINC_HALF
                rx[start:start + len(tx), a] += gain * h * tx
    rx = rx[SINC_HALF:]
    rx *= np.exp(2j * np.pi * cfo_tones / n_fft * np.arange(len(rx)))[:, None]
    level = np.mean(np.abs(rx[t0:t0 + n_fft]) ** 2)
    sigma = np.sqrt(level * 10 ** (-snr_db / 10) / 2)
    rx += sigma * (rng.standard_normal(rx.shape) + 1j * rng.standard_normal(rx.shape))
    scale = 2047 * 10 ** (-15 / 20) / np.sqrt(level)
    samples = np.round(rx.real * scale) + 1j * np.round(rx.imag * scale)
    return np.clip(samples.real, -2048, 2047) + 1j * np.clip(samples.imag, -2048, 2047), t0 + frac


def interference_db(t0, paths, powers, bw, cp_fraction):
    """Leak of the paths outside the data CP window at the worse end of the drift, 2 rho delta / N."""
    n_fft = model.MODES[bw][0]
    backoff = n_fft // 64
    cp = n_fft // cp_fraction
    share = np.asarray(powers) / np.sum(powers)
    worst = 0.0
    drift_max = DRIFT[(bw, cp_fraction)]
    for drift in (0, drift_max, -drift_max):
        tau = np.asarray(paths) - t0 - drift
        leak = np.maximum(0, -backoff - tau) + np.maximum(0, tau - (cp - backoff))
        worst = max(worst, float(np.sum(share * np.minimum(2 * leak / n_fft, 1))))
    return 10 * np.log10(max(worst, 1e-9))


def trial(scenario, snr_db, rng):
    _, bw, delays, powers, fading, wrap, cp_fraction = scenario
    n_fft = model.MODES[bw][0]
    if wrap:
        coarse_tones = 7.9 * rng.choice([-1, 1])
        true_tones = coarse_tones - 16 * np.sign(coarse_tones)
    else:
        coarse_tones = rng.uniform(-7.5, 7.5)
        true_tones = coarse_tones + rng.uniform(-0.02, 0.02)
    coarse = model.wrap32(round(coarse_tones / n_fft * 2 ** 32))
    samples, t0 = receive(bw, delays, powers, fading, true_tones, snr_db, rng)
    if wrap:
        reference, second = model.wrap_hypothesis(bw, coarse)[1:]
    else:
        reference = model.ltf_reference(bw, coarse)
        second = model.ltf_reference(bw, coarse, model.second_offset(bw))
    metric = np.sum(np.abs(model.correlate(samples, reference)), axis=1)
    lag = model.second_offset(bw)
    metric2 = np.zeros_like(metric)
    metric2[:len(metric) - lag] = np.sum(np.abs(model.correlate(samples, second)), axis=1)[lag:]
    first = int(np.floor(t0)) - n_fft // 8
    peak = first + int(np.argmax(metric[first:first + n_fft // 2]))
    found = model.energy_t0(metric, metric2, peak, bw, 0xF)
    paths = [t0 + d for d in delays]
    return found - (t0 + delays[0]), interference_db(found, paths, powers, bw, cp_fraction)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    print(f"{'channel':22} {'SNR':>4} {'T0 error min':>12} {'median':>7} {'max':>6} "
          f"{'worst leak dB':>13} {'above -30 dB':>12}")
    for scenario in SCENARIOS:
        for snr_db in SNRS:
            results = [trial(scenario, snr_db, rng) for _ in range(args.trials)]
            error = np.array([e for e, _ in results])
            leak = np.array([i for _, i in results])
            print(f"{scenario[0]:22} {snr_db:4.0f} {error.min():12.1f} {np.median(error):7.1f} "
                  f"{error.max():6.1f} {leak.max():13.1f} {int(np.sum(leak > -30)):>7}/{len(leak)}")


if __name__ == "__main__":
    main()

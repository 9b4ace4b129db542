#!/usr/bin/env python3
"""Share of the pilot tracker in the EVM: the model's tracked output against the
same output after a data-aided fit of common phase and slope per symbol."""
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))
from dv.model import air, channel, rx, stimulus, tx  # noqa: E402


def fit_phase_slope(x, points, tones):
    # Weighted least squares on the residual angle, from a lag-one start
    z = np.sum(x * np.conj(points), axis=0)
    w = np.abs(z)
    k = tones.astype(float)
    step = np.diff(k).min()
    slope = np.angle(np.sum(z[1:] * np.conj(z[:-1]) * (np.diff(k) == step))) / step
    phase = np.angle(np.sum(z * np.exp(-1j * slope * k)))
    for _ in range(5):
        r = np.angle(z * np.exp(-1j * (phase + slope * k)))
        a = np.array([[np.sum(w), np.sum(w * k)], [np.sum(w * k), np.sum(w * k * k)]])
        b = np.array([np.sum(w * r), np.sum(w * k * r)])
        d = np.linalg.solve(a, b)
        phase += d[0]
        slope += d[1]
    return phase + slope * k


def share(name, pairs, tones):
    tracked, fitted = [], []
    for points, x_all in pairs:
        for s in range(x_all.shape[0]):
            x = x_all[s]
            p = points[s]
            tracked.append(np.abs(x - p) ** 2)
            angle = fit_phase_slope(x, p, tones)
            fitted.append(np.abs(x * np.exp(-1j * angle)[None, :] - p) ** 2)
    e_tracked = 10 * np.log10(np.mean(np.concatenate([t.ravel() for t in tracked])))
    e_fitted = 10 * np.log10(np.mean(np.concatenate([t.ravel() for t in fitted])))
    print(f"{name}: EVM tracked {e_tracked:.2f} dB, after the data-aided fit {e_fitted:.2f} dB, "
          f"tracker share {e_tracked - e_fitted:.3f} dB")


def accuracy_conditions(channels=6):
    # 4x4 4096-QAM, 16 Rayleigh taps, 40 dB, as the accuracy target states
    num = air.NUMEROLOGY[80]
    pairs = []
    for seed in range(channels):
        ppdu = tx.build(80, 4, 6, cp=0, n_sym=6, seed=100 + seed)
        rng = np.random.default_rng(100 + seed)
        taps = channel.rayleigh_taps(rng, 16)
        samples, truths, _ = channel.front_end([ppdu], rng, [taps], [16.0], snr_db=40.0,
                                               level_dbfs=-15.0)
        result = rx.receive(samples, 80, {}, genie=[truths[0]])[0]
        pairs.append((ppdu.points, result.x))
    share(f"accuracy conditions, {channels} channels", pairs, np.asarray(num.data))


def case_share(name):
    case = stimulus.load_case(name)
    ppdus, truths, _, results, _ = stimulus.generate(case)
    num = air.NUMEROLOGY[case["bw"]]
    pairs = []
    for ppdu, result in zip(ppdus, stimulus.match(results, truths, num)):
        if result is None or result.x is None:
            print(f"{name}: a PPDU was not received")
            continue
        pairs.append((ppdu.points, result.x))
    share(name, pairs, np.asarray(num.data))


def main():
    for name in sys.argv[1:]:
        if name == "accuracy":
            accuracy_conditions()
        else:
            case_share(name)


if __name__ == "__main__":
    main()

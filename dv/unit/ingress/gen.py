"""Sample stream and NumPy goldens for the ingress buffer test."""
import argparse
from pathlib import Path

import numpy as np

N_ANT = 4
FFT_SIZES = {80: 512, 160: 1024, 320: 2048}
BW_CODES = {80: 0, 160: 1, 320: 2}
ANT_MASK = 0b1101
N_SAMPLES = 28000

# Power profile: noise, packet, noise again after the signal is lost
PACKET = (6000, 16000)
NOISE_SIGMA = 20.0
PACKET_SIGMA = 400.0
MASKED_SIGMA = 1500.0

LATCHES = (3000, 9000)
ARM = 9100
LOSS_SHIFT = 3

# Carrier change in the packet, while samples arrive at 8/9
SWITCH = 7000


def make_samples(rng):
    sigma = np.full(N_SAMPLES, NOISE_SIGMA)
    sigma[PACKET[0] : PACKET[1]] = PACKET_SIGMA
    samples = np.zeros((N_SAMPLES, N_ANT, 2), dtype=np.int64)
    for a in range(N_ANT):
        scale = sigma if ANT_MASK >> a & 1 else np.full(N_SAMPLES, MASKED_SIGMA)
        samples[:, a, :] = np.round(rng.standard_normal((N_SAMPLES, 2)) * scale[:, None])
    return np.clip(samples, -2048, 2047)


def power(samples):
    mask = np.array([ANT_MASK >> a & 1 for a in range(N_ANT)])
    return (samples.astype(np.int64) ** 2).sum(axis=2) @ mask


def window_mean(pwr, count, fft_n, origin=0):
    """Mean over the last fft_n samples that end on a sub-block boundary.

    Sub-blocks are counted from origin, the first sample accepted under the
    carrier in force, and nothing before it is in the window.
    """
    sub_block = fft_n // 8
    end = origin + (count - origin) // sub_block * sub_block
    start = max(end - fft_n, origin)
    return int(pwr[start:end].sum()) // fft_n


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bw", type=int, choices=sorted(FFT_SIZES), default=80)
    parser.add_argument("--switch-to", type=int, choices=sorted(FFT_SIZES))
    args = parser.parse_args()
    new_bw = args.bw if args.switch_to is None else args.switch_to
    origin = 0 if args.switch_to is None else SWITCH
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    samples = make_samples(rng)
    lines = []
    for s in samples:
        word = 0
        for a in range(N_ANT):
            re, im = (int(v) & 0xFFF for v in s[a])
            word |= ((re << 12) | im) << (24 * a)
        lines.append(f"{word:024x}")
    (out / "samples.hex").write_text("\n".join(lines) + "\n")

    # Sub-blocks restart at the first sample accepted under the new carrier
    pwr = power(samples)
    rssi = [
        window_mean(pwr, count, FFT_SIZES[args.bw])
        if count < origin
        else window_mean(pwr, count, FFT_SIZES[new_bw], origin)
        for count in LATCHES
    ]

    # First sub-block boundary after arming where the window mean drops
    fft_n = FFT_SIZES[new_bw]
    sub_block = fft_n // 8
    threshold = rssi[-1] >> LOSS_SHIFT
    first = origin + ((ARM - origin) // sub_block + 2) * sub_block
    loss = next(
        b
        for b in range(first, N_SAMPLES, sub_block)
        if window_mean(pwr, b, fft_n, origin) < threshold
    )

    switch = N_SAMPLES if args.switch_to is None else SWITCH
    events = [N_SAMPLES, *LATCHES, *rssi, ARM, LOSS_SHIFT, loss, BW_CODES[args.bw]]
    events += [switch, BW_CODES[new_bw]]
    (out / "events.hex").write_text("\n".join(f"{v:08x}" for v in events) + "\n")


if __name__ == "__main__":
    main()

"""Channel records in tone pairs and a double-precision MMSE model for the two-lane weight test.
Refresh passes of the channel update send one tone a cycle, in the lane of its parity."""
import argparse
from pathlib import Path

import numpy as np

MAN_W = 12
K_MAX = {512: 241, 2048: 961}
GRID = {0: 1.0, 1: 2.0, 2: 10.0, 3: 42.0, 4: 170.0, 5: 682.0, 6: 2730.0}
BITS = {0: 1, 1: 2, 2: 4, 3: 6, 4: 8, 5: 10, 6: 12}

# Residual bounds of the accuracy page, by condition of P
KAPPA_BOUNDS = [(10.0, 2.0**-14), (1e2, 2.0**-12), (1e3, 2.0**-9), (1e4, 2.0**-6),
                (1e5, 2.0**-3)]
ONE_STREAM_BOUND = 2.0**-16
DEGENERATE_BOUND = 2.0**-3

# PPDU number, streams, modulation code, channel amplitude in LSB, SNR in dB, FFT size,
# midamble passes. PPDUs 4 and 5 fill both banks with the 1920 tones of 2048 points.
PPDUS = [
    (0, 4, 6, 2000.0, 40.0, 512, 2),
    (1, 2, 2, 16000.0, 30.0, 512, 1),
    (2, 3, 1, 6.0, 25.0, 512, 0),
    (3, 1, 0, 500.0, 20.0, 512, 1),
    (4, 4, 4, 3000.0, 35.0, 2048, 1),
    (5, 2, 3, 1000.0, 30.0, 2048, 2),
    (6, 3, 2, 800.0, 30.0, 512, 0),
    (7, 1, 1, 400.0, 25.0, 512, 0),
]
PASS_HDR, PASS_MIMO, PASS_MID, PASS_REFRESH = 0, 1, 2, 3
# Refresh passes after a PPDU's training passes: every tone once, new channels
REFRESH_PASSES = {0: 1, 4: 1}
# Tones whose H is zero or one LSB per stream in every pass of these PPDUs
EDGE_PPDUS = (0, 2, 7)
ZERO_TONE, TINY_TONE = 20, 21
# Smallest c = 1 - b of the weight former's 30-bit grid
C_MIN = 2.0**-30
# The Gram unit adds sigma^2 on its grid of 8 fraction bits, dropping the bits below
P_FRAC = 8


def occupied_pairs(n_fft):
    """Ascending pairs of adjacent occupied tones."""
    k = K_MAX[n_fft]
    return [(t, t + 1) for t in range(-k, -2, 2)] + [(t, t + 1) for t in range(2, k, 2)]


def crandn(rng, *shape):
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)


def to_mfloat(value):
    """Round a positive value to the 12-bit mini-float, returning (exp, man, value)."""
    e = int(np.floor(np.log2(value)))
    man = int(round(value / 2.0 ** (e - MAN_W + 1)))
    if man >= 1 << MAN_W:
        man >>= 1
        e += 1
    return e, man, man * 2.0 ** (e - MAN_W + 1)


def constellation(rng, modulation, n):
    if modulation == 0:
        return rng.choice([-1.0, 1.0], n) + 0j
    a = BITS[modulation] // 2
    levels = 2 * np.arange(2**a) - (2**a - 1)
    return (rng.choice(levels, n) + 1j * rng.choice(levels, n)) / np.sqrt(GRID[modulation])


def quantize(h):
    return np.clip(np.round(h.real), -32768, 32767) + 1j * np.clip(np.round(h.imag), -32768, 32767)


def degenerate(n_ss, index):
    """Dead antenna on every seventh tone of 4 streams, two equal columns on every eleventh."""
    return (n_ss == 4 and index % 7 == 3) or (n_ss >= 2 and index % 11 == 5)


def channel(rng, n_ss, amp, index):
    h = crandn(rng, 4, n_ss) * amp
    if n_ss == 4 and index % 7 == 3:
        h[index % 4, :] = 0
    if n_ss >= 2 and index % 11 == 5:
        h[:, 1] = h[:, 0]
    return quantize(h)


def edge_kind(ppdu, index):
    """1 for a tone with zero H, 2 for one LSB on antenna s of stream s, else 0."""
    if ppdu not in EDGE_PPDUS:
        return 0
    return {ZERO_TONE: 1, TINY_TONE: 2}.get(index, 0)


def edge_channel(kind, h):
    if kind == 1:
        return np.zeros_like(h)
    if kind == 2:
        tiny = np.zeros_like(h)
        for s in range(h.shape[1]):
            tiny[s, s] = 1
        return tiny
    return h


def residual_bound(streams, special, p):
    if streams == 1:
        return ONE_STREAM_BOUND
    if special:
        return DEGENERATE_BOUND
    kappa = np.linalg.cond(p)
    for limit, bound in KAPPA_BOUNDS:
        if kappa < limit:
            return bound
    return DEGENERATE_BOUND


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    # Midamble and refresh channels come from streams of their own
    mid_rng = np.random.default_rng(args.seed + 1)
    refresh_rng = np.random.default_rng(args.seed + 2)

    recs, golds, passes, rpts = [], [], [], []
    for ppdu, n_ss, modulation, amp, snr_db, n_fft, n_mid_passes in PPDUS:
        tones = [t for pair in occupied_pairs(n_fft) for t in pair]
        sigma2 = n_ss * amp**2 / 10 ** (snr_db / 10)
        s_exp, s_man, sigma2_q = to_mfloat(sigma2)
        hmats = [channel(rng, n_ss, amp, i) for i in range(len(tones))]
        for pass_id in ([PASS_HDR, PASS_MIMO] + [PASS_MID] * n_mid_passes
                        + [PASS_REFRESH] * REFRESH_PASSES.get(ppdu, 0)):
            pass_rng = {PASS_MID: mid_rng, PASS_REFRESH: refresh_rng}.get(pass_id, rng)
            if pass_id in (PASS_MID, PASS_REFRESH):
                hmats = [channel(pass_rng, n_ss, amp, i) for i in range(len(tones))]
            streams = 1 if pass_id == PASS_HDR else n_ss
            grid = 256.0 * np.sqrt(GRID[0 if pass_id == PASS_HDR else modulation])
            sinr_sum = np.zeros(4)
            passes.append([len(recs), len(tones), ppdu, pass_id, n_fft])
            for i, tone in enumerate(tones):
                lane = tone & 1
                h = np.zeros((4, 4), dtype=complex)
                h[:, :streams] = hmats[i][:, :streams] if pass_id else quantize(crandn(rng, 4, 1) * amp)
                edge = edge_kind(ppdu, i)
                h[:, :streams] = edge_channel(edge, h[:, :streams])
                hs = h[:, :streams]
                g = np.zeros((4, 4), dtype=complex)
                sinr = np.zeros(4)
                special = int(pass_id != PASS_HDR and degenerate(n_ss, i))
                # A singular P gives SINR 0 and zero weights. On the MIMO pass c = 1 - b
                # is kept at or above the grid's least value and the SINR at or above 0.
                singular = 0
                if pass_id == PASS_HDR:
                    p = hs.conj().T @ hs
                    energy = np.real(p[0, 0])
                    if energy == 0:
                        singular = 1
                    else:
                        g[0, :] = hs[:, 0].conj() / energy * grid
                        sinr[0] = energy / sigma2_q
                else:
                    p = hs.conj().T @ hs + sigma2_q * np.eye(streams)
                    pinv = np.linalg.inv(p)
                    b = sigma2_q * np.real(np.diag(pinv))
                    c = np.maximum(1 - b, C_MIN)
                    g[:streams, :] = (pinv @ hs.conj().T) / c[:, None] * grid
                    sinr[:streams] = np.maximum(1 / b - 1, 0.0)
                    # A zero column has SINR 0 exactly, which 1 / b - 1 meets only to rounding
                    sinr[:streams][~hs.any(axis=0)] = 0.0
                    sinr_sum += sinr
                bound = residual_bound(streams, special, p)
                sym = np.zeros(4, dtype=complex)
                sym[:streams] = constellation(pass_rng, 0 if pass_id == PASS_HDR else modulation,
                                              streams)
                noise = crandn(pass_rng, 4) * np.sqrt(sigma2_q)
                y = hs @ sym[:streams] + noise
                x = g @ y

                # Each lane has its own first and last record, and a refresh has neither
                first = int(i < 2 and pass_id != PASS_REFRESH)
                last = int(i >= len(tones) - 2 and pass_id != PASS_REFRESH)
                sig = (s_exp, s_man) if (pass_id != PASS_HDR or last) else (0, 0)
                hint = []
                for r in range(4):
                    for s in range(4):
                        hint += [int(h[r, s].real), int(h[r, s].imag)]
                recs.append([lane, pass_id, ppdu, streams - 1, modulation, first, last, tone,
                             sig[0], sig[1]] + hint)
                full = np.eye(4, dtype=complex)
                full[:streams, :streams] = p
                if pass_id != PASS_HDR:
                    sigma2_grid = np.floor(sigma2_q * 2**P_FRAC) / 2**P_FRAC
                    full[:streams, :streams] += (sigma2_grid - sigma2_q) * np.eye(streams)
                row = [ppdu, pass_id, tone, streams, special, bound]
                for s in range(4):
                    for r in range(4):
                        row += [g[s, r].real, g[s, r].imag]
                row += list(sinr)
                for r in range(4):
                    row += [y[r].real, y[r].imag]
                for s in range(4):
                    row += [x[s].real, x[s].imag]
                for s in range(4):
                    row += [sym[s].real * grid, sym[s].imag * grid]
                row += [full[d, d].real for d in range(4)]
                for a, c in ((0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)):
                    row += [full[a, c].real, full[a, c].imag]
                row += [edge, singular]
                golds.append(row)
            if pass_id == PASS_MIMO:
                rpts.append([ppdu] + list(sinr_sum / len(tones)))

    with open(out / "mmse_recs.txt", "w") as f:
        for r in recs:
            f.write(" ".join(str(v) for v in r) + "\n")
    with open(out / "mmse_gold.txt", "w") as f:
        for r in golds:
            f.write(" ".join(str(v) for v in r[:5]) + " " + " ".join(f"{v:.12e}" for v in r[5:]) + "\n")
    with open(out / "mmse_passes.txt", "w") as f:
        for r in passes:
            f.write(" ".join(str(v) for v in r) + "\n")
    with open(out / "mmse_rpt.txt", "w") as f:
        for r in rpts:
            f.write(f"{r[0]} " + " ".join(f"{v:.12e}" for v in r[1:]) + "\n")
    print(f"{len(recs)} records in {len(passes)} passes, {len(rpts)} MIMO passes in {out}")


if __name__ == "__main__":
    main()

"""Accuracy budget runs: EVM with quantization points, the P x P^-1 residual, channel tracking."""
import argparse
import math
import sys

import numpy as np

from . import channel, rx, tx


BLOCK_SYMBOLS = 32


def evm_db(result, ppdu):
    return 10.0 * np.log10(np.mean(np.abs(result.x - ppdu.points) ** 2))


class BlockEvm:
    """Error and reference power of equalized tones, whole and per block of data symbols."""

    def __init__(self):
        self.error = {}
        self.power = {}

    def add(self, symbol, x, ideal):
        block = symbol // BLOCK_SYMBOLS
        self.error[block] = self.error.get(block, 0.0) + float(np.sum(np.abs(x - ideal) ** 2))
        self.power[block] = self.power.get(block, 0.0) + float(np.sum(np.abs(ideal) ** 2))

    def whole_db(self):
        return 10.0 * math.log10(sum(self.error.values()) / sum(self.power.values()))

    def blocks_db(self):
        return [10.0 * math.log10(self.error[b] / self.power[b]) for b in sorted(self.power)]


def ppdu_block_evm(result, ppdu):
    """Double-precision EVM of one PPDU, whole and per block of BLOCK_SYMBOLS data symbols."""
    evm = BlockEvm()
    for symbol in range(ppdu.n_sym):
        evm.add(symbol, result.x[symbol], ppdu.points[symbol])
    return evm.whole_db(), evm.blocks_db()


VARIANTS = {
    "double precision": {},
    "FFT SQNR 55 dB": {"fft_sqnr_db": 55.0},
    "Q8 output grid": {"q8": True},
    "weights 12-bit mantissa": {"weight_bits": 12},
    "weights 16-bit mantissa": {"weight_bits": 16},
    "all of FFT 55 dB, Q8, 16-bit weights": {"fft_sqnr_db": 55.0, "q8": True, "weight_bits": 16},
}


def evm_table(channels, bw, snr_db, level_dbfs, n_sym):
    rows = {name: [] for name in VARIANTS}
    rows["acquired (not genie)"] = []
    for seed in range(channels):
        ppdu = tx.build(bw, 4, 6, cp=0, n_sym=n_sym, seed=100 + seed)
        rng = np.random.default_rng(100 + seed)
        taps = channel.rayleigh_taps(rng, 16)
        samples, truths, _ = channel.front_end([ppdu], rng, [taps], [16.0], snr_db=snr_db,
                                               level_dbfs=level_dbfs)
        for name, options in VARIANTS.items():
            result = rx.receive(samples, bw, options, genie=[truths[0]])[0]
            rows[name].append(evm_db(result, ppdu))
        found = rx.receive(samples, bw)
        rows["acquired (not genie)"].append(evm_db(found[0], ppdu) if found else np.nan)
    return rows


def round_block(x, bits):
    peak = np.max(np.maximum(np.abs(x.real), np.abs(x.imag)), axis=(-2, -1), keepdims=True)
    exponent = np.ceil(np.log2(np.maximum(peak, 1e-300)))
    step = 2.0 ** (exponent - (bits - 1))
    return (np.rint(x.real / step) + 1j * np.rint(x.imag / step)) * step


def inv2(a, bits):
    det = np.real(a[:, 0, 0] * a[:, 1, 1] - a[:, 0, 1] * a[:, 1, 0])
    # A zero determinant saturates the reciprocal, as the reciprocal unit flags it.
    tiny = 2.0 ** -(2 * bits)
    recip = round_block(1.0 / np.maximum(np.abs(det), tiny)[:, None, None] * np.sign(det + (det == 0))[:, None, None] + 0j, bits)
    adj = np.empty_like(a)
    adj[:, 0, 0] = a[:, 1, 1]
    adj[:, 1, 1] = a[:, 0, 0]
    adj[:, 0, 1] = -a[:, 0, 1]
    adj[:, 1, 0] = -a[:, 1, 0]
    return round_block(adj * recip, bits)


def block_inverse(p, bits):
    """4x4 Hermitian inverse by 2x2 Schur complement, every block rounded to bits."""
    p = round_block(p, bits)
    a, b, d = p[:, :2, :2], p[:, :2, 2:], p[:, 2:, 2:]
    bh = np.conj(np.swapaxes(b, 1, 2))
    a_inv = inv2(a, bits)
    t = round_block(a_inv @ b, bits)
    s = round_block(d - bh @ t, bits)
    s_inv = inv2(s, bits)
    top_right = round_block(-t @ s_inv, bits)
    top_left = round_block(a_inv - top_right @ np.conj(np.swapaxes(t, 1, 2)), bits)
    out = np.empty_like(p)
    out[:, :2, :2] = top_left
    out[:, :2, 2:] = top_right
    out[:, 2:, :2] = np.conj(np.swapaxes(top_right, 1, 2))
    out[:, 2:, 2:] = s_inv
    return out


def residual_table(bits_list, snr_db, tones=4000, seed=7):
    rng = np.random.default_rng(seed)
    sigma2 = 10.0 ** (-snr_db / 10.0)
    h = (rng.standard_normal((tones, 4, 4)) + 1j * rng.standard_normal((tones, 4, 4))) / np.sqrt(2)
    dead = h.copy()
    dead[:, 3, :] = 0.0
    rank2 = h.copy()
    rank2[:, :, 2:] = h[:, :, :2]
    rows = {}
    for name, matrix in (("i.i.d. Rayleigh", h), ("dead antenna", dead), ("rank 2", rank2)):
        p = np.conj(np.swapaxes(matrix, 1, 2)) @ matrix + sigma2 * np.eye(4)[None]
        scale = 2.0 ** -np.ceil(np.log2(np.max(np.abs(p), axis=(1, 2))))
        p = p * scale[:, None, None]
        condition = np.linalg.cond(p)
        results = []
        for bits in bits_list:
            residual = np.max(np.abs(p @ block_inverse(p, bits) - np.eye(4)[None]), axis=(1, 2))
            results.append((np.percentile(residual, 50), np.percentile(residual, 99), residual.max()))
        rows[name] = (np.median(condition), np.max(condition), results)
    return rows


def tracking_table(channels, bw, snr_db, n_ss, modulation, cp, n_sym, period, doppler_hz):
    """EVM of genie receptions on Doppler channels, midambles used and ignored."""
    rows = {"midambles used": [], "midambles ignored": []}
    for seed in range(channels):
        ppdu = tx.build(bw, n_ss, modulation, cp=cp, n_sym=n_sym, seed=200 + seed, mid=period)
        rng = np.random.default_rng(200 + seed)
        taps = channel.FadingTaps(rng, doppler_hz, ppdu.num.sample_rate, 16)
        samples, truths, _ = channel.front_end([ppdu], rng, [taps], [16.0], snr_db=snr_db)
        for name, used in (("midambles used", True), ("midambles ignored", False)):
            result = rx.receive(samples, bw, {"midambles": used}, genie=[truths[0]])[0]
            rows[name].append(ppdu_block_evm(result, ppdu))
    return rows


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--channels", type=int, default=4)
    parser.add_argument("--bw", type=int, default=80)
    parser.add_argument("--snr", type=float, default=40.0)
    parser.add_argument("--n-sym", type=int, default=6)
    parser.add_argument("--doppler", type=float, default=None,
                        help="Doppler frequency in Hz: run the tracking table instead")
    parser.add_argument("--mid", type=int, default=16, help="midamble period of the tracking table")
    parser.add_argument("--n-ss", type=int, default=4)
    args = parser.parse_args(argv)

    if args.doppler is not None:
        rows = tracking_table(args.channels, args.bw, args.snr, args.n_ss, 6, 0, args.n_sym,
                              args.mid, args.doppler)
        print(f"EVM in dB, {args.n_ss} streams, 4096-QAM, {args.snr} dB SNR, 16 taps, {args.bw} MHz, "
              f"{args.n_sym} symbols, M = {args.mid}, Doppler {args.doppler} Hz, "
              f"per block of {BLOCK_SYMBOLS} symbols")
        for name, values in rows.items():
            for whole, blocks in values:
                print(f"  {name:18s} whole {whole:7.2f}  blocks " + " ".join(f"{v:7.2f}" for v in blocks))
        return 0

    for level in (-15.0, -30.0):
        rows = evm_table(args.channels, args.bw, args.snr, level, args.n_sym)
        print(f"EVM in dB, 4x4 4096-QAM, {args.snr} dB SNR, 16 taps, {args.bw} MHz, input {level} dBFS")
        reference = np.array(rows["double precision"])
        for name, values in rows.items():
            values = np.array(values)
            print(f"  {name:40s} " + " ".join(f"{v:7.2f}" for v in values) +
                  f"   mean {np.mean(values):7.2f}  worst delta {np.max(values - reference):5.2f}")

    bits_list = (16, 18, 20, 24)
    print(f"P x P^-1 residual (max abs entry), {args.snr} dB, bits {bits_list}")
    for name, (cond_median, cond_max, results) in residual_table(bits_list, args.snr).items():
        cells = "  ".join(f"{b}: {r[0]:.1e}/{r[1]:.1e}/{r[2]:.1e}" for b, r in zip(bits_list, results))
        print(f"  {name:16s} cond median {cond_median:.1e} max {cond_max:.1e}  {cells}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

"""Multipath channel and front end: offsets, noise, quantization, valid pattern."""
import math

import numpy as np

from . import air

FULL_SCALE = 2048
SAMPLE_MAX = 2047
RESAMPLE_HALF = 64
KAISER_BETA = 8.0
# Power series of I0 in z^2 / 4: terms 1 / (k!)^2, enough for z up to 8
I0_SERIES = [1.0 / math.factorial(k) ** 2 for k in range(30)]
DOPPLER_SINES = 32
DOPPLER_BLOCK = 32
DOPPLER_RUN = 64


def tap_powers(n_taps=16, profile="exponential", decay_db=1.0):
    """Tap powers summing to one; profile may also be a list of powers, zeros allowed."""
    if not isinstance(profile, str):
        power = np.asarray(profile, dtype=float)
    elif profile == "uniform":
        power = np.ones(n_taps)
    else:
        power = 10.0 ** (-decay_db * np.arange(n_taps) / 10.0)
    return power / power.sum()


def rayleigh_taps(rng, n_taps=16, profile="exponential", decay_db=1.0, n_rx=4, n_tx=4,
                  rank=None, fading="rayleigh"):
    """I.i.d. Rayleigh taps (rx, tx, tap), unit total power per antenna pair.

    rank limits the channel's rank by repeating tx columns (rank-deficient cases).
    profile may also be a list of tap powers, zeros allowed. With fading "phase"
    every tap keeps its power exactly and only its phase is random.
    """
    power = tap_powers(n_taps, profile, decay_db)
    n_taps = len(power)
    if fading == "phase":
        taps = np.exp(2j * np.pi * rng.random((n_rx, n_tx, n_taps))) * np.sqrt(power)
    else:
        taps = (rng.standard_normal((n_rx, n_tx, n_taps)) +
                1j * rng.standard_normal((n_rx, n_tx, n_taps))) * np.sqrt(power / 2.0)
    return limit_rank(taps, rank)


def limit_rank(taps, rank):
    """Repeat tx columns (axis -2) from column rank on.

    Repeated columns are turned by a quarter turn, because an exact copy would
    cancel the Hadamard-coded MLTF symbols and look like a lost signal.
    """
    n_tx = taps.shape[-2]
    if rank is not None and rank < n_tx:
        for tx in range(rank, n_tx):
            taps[..., tx, :] = 1j * taps[..., tx % rank, :]
    return taps


def null_taps(rng, n_fft, tone, n_rx=4, n_tx=4):
    """Two equal Rayleigh taps one sample apart, H(k) = h (1 - exp(-j 2 pi (k - tone) / N)).

    Every antenna pair has its null exactly on the tone.
    """
    h = (rng.standard_normal((n_rx, n_tx)) + 1j * rng.standard_normal((n_rx, n_tx))) / 2.0
    return np.stack([h, -h * np.exp(2j * np.pi * tone / n_fft)], axis=-1)


def correlated_taps(rng, share, n_rx=4, n_tx=4):
    """Flat Rayleigh channel whose tx columns 1 on are column 0 plus share times a column of their own."""
    g = (rng.standard_normal((n_rx, n_tx)) + 1j * rng.standard_normal((n_rx, n_tx))) / np.sqrt(2.0)
    h = g[:, :1] + share * g
    h[:, 0] = g[:, 0]
    return h[..., None]


def unitary_taps(rng, n=4):
    """Flat channel of a random unitary matrix, scaled to unit mean power per antenna pair."""
    a = rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))
    q, r = np.linalg.qr(a)
    q = q * (np.diag(r) / np.abs(np.diag(r)))[None, :]
    return (np.sqrt(n) * q)[..., None]


def shaped_taps(rng, shape, n_fft):
    """Taps of a per-PPDU channel shape: null, correlated, unitary or uniform."""
    if shape["kind"] == "uniform":
        return rayleigh_taps(rng, shape["taps"], "uniform")
    if shape["kind"] == "null":
        return null_taps(rng, n_fft, shape["tone"])
    if shape["kind"] == "correlated":
        return correlated_taps(rng, shape["share"])
    if shape["kind"] == "unitary":
        return unitary_taps(rng)
    raise ValueError(f"unknown channel shape {shape['kind']}")


def preamble_gain(received, level_dbfs):
    """Gain of each antenna that puts its preamble's mean power at level_dbfs, 0 where it is silent."""
    power = np.mean(np.abs(received) ** 2, axis=1)
    target = FULL_SCALE ** 2 * 10.0 ** (level_dbfs / 10.0)
    return np.where(power > 0.0, np.sqrt(target / np.maximum(power, 1e-300)), 0.0)


class FadingTaps:
    """Rayleigh taps that change with time under a classic (Jakes) Doppler spectrum.

    Each tap of each antenna pair is a sum of DOPPLER_SINES sinusoids at
    fd cos(a), with the arrival angles a spread over the circle (one in each of
    equal sectors, at a random place) and random phases, so its autocorrelation
    tends to J0(2 pi fd tau). The power profile is that of rayleigh_taps.
    """

    def __init__(self, rng, doppler_hz, sample_rate, n_taps=16, profile="exponential",
                 decay_db=1.0, n_rx=4, n_tx=4, rank=None):
        self.power = tap_powers(n_taps, profile, decay_db)
        shape = (n_rx, n_tx, len(self.power), DOPPLER_SINES)
        angle = 2.0 * np.pi * (np.arange(DOPPLER_SINES) + rng.random(shape)) / DOPPLER_SINES
        self.frequency = doppler_hz / sample_rate * np.cos(angle)
        self.phase = 2.0 * np.pi * rng.random(shape)
        self.rank = rank

    @property
    def n_taps(self):
        return len(self.power)

    def at(self, times):
        """Taps (time, rx, tx, tap) at sample times on the transmitter's axis."""
        times = np.asarray(times, dtype=float)
        taps = np.zeros((len(times),) + self.frequency.shape[:3], complex)
        for sine in range(DOPPLER_SINES):
            turn = self.frequency[None, ..., sine] * times[:, None, None, None]
            taps += np.exp(1j * (2.0 * np.pi * turn + self.phase[None, ..., sine]))
        taps *= np.sqrt(self.power / DOPPLER_SINES)
        return limit_rank(taps, self.rank)

    def at_steps(self, first, step, count, run=DOPPLER_RUN):
        """Taps like at() at times first + n step, n below count, to within rounding.

        Only the first time of each run of times takes exponentials. The others
        turn its phasors by a table of each sine's turns within a run, so a run
        costs one matrix product in place of an exponential per sine and tap.
        """
        frequency = self.frequency.reshape(-1, DOPPLER_SINES)
        phase = self.phase.reshape(-1, DOPPLER_SINES)
        n_runs = -(-count // run)
        starts = first + np.arange(n_runs) * (run * step)
        begin = np.exp(1j * (2.0 * np.pi * frequency[:, None, :] * starts[None, :, None]
                             + phase[:, None, :]))
        turns = np.exp(2j * np.pi * frequency[:, :, None] * (np.arange(run) * step)[None, None, :])
        taps = np.matmul(begin, turns)
        taps = taps.reshape(len(frequency), -1)[:, :count].T
        taps = taps.reshape((count,) + self.frequency.shape[:3])
        taps *= np.sqrt(self.power / DOPPLER_SINES)
        return limit_rank(taps, self.rank)

    def apply(self, waveform, origin, spacing=1, block=DOPPLER_BLOCK):
        """Convolve like apply_taps, the taps held over blocks of samples.

        The taps of each block are those at its centre, origin being the time of
        the waveform's first sample.
        """
        n_tx = waveform.shape[0]
        lead = (self.n_taps - 1) * spacing
        length = waveform.shape[1] + lead
        n_blocks = -(-length // block)
        padded = np.zeros((n_tx, lead + n_blocks * block), complex)
        padded[:, lead:lead + waveform.shape[1]] = waveform
        taps = self.at_steps(origin + (block - 1) / 2.0, block, n_blocks)
        out = np.zeros((taps.shape[1], n_blocks, block), complex)
        for tap in range(self.n_taps):
            begin = lead - tap * spacing
            chunk = padded[:, begin:begin + n_blocks * block].reshape(n_tx, n_blocks, block)
            out += np.einsum("brt,tbn->rbn", taps[..., tap], chunk)
        return out.reshape(taps.shape[1], -1)[:, :length]


def apply_taps(waveform, taps, spacing=1, block=4096):
    """Convolve the tx chains with the taps; the output keeps the channel tail."""
    n_rx, n_tx, n_taps = taps.shape
    n_in = waveform.shape[1]
    lead = (n_taps - 1) * spacing
    length = n_in + lead
    padded = np.zeros((n_tx, lead + length), complex)
    padded[:, lead:lead + n_in] = waveform
    matrices = [np.ascontiguousarray(taps[:, :, tap]) for tap in range(n_taps)]
    out = np.empty((n_rx, length), complex)

    # Blocks that stay in cache while every tap is added
    for first in range(0, length, block):
        last = min(first + block, length)
        total = np.zeros((n_rx, last - first), complex)
        for tap, matrix in enumerate(matrices):
            begin = lead + first - tap * spacing
            total += matrix @ padded[:, begin:begin + last - first]
        out[:, first:last] = total
    return out


def resample(signal, offset_ppm, start=0.0):
    """Sample the signal at t_n = start + n (1 + offset_ppm 1e-6) with a Kaiser-windowed sinc.

    A positive offset means the receiver samples slower than the transmitter, so
    the PPDU appears shorter at the receiver.
    """
    if offset_ppm == 0.0 and start == 0.0:
        return signal.copy()
    ratio = 1.0 + offset_ppm * 1e-6
    n_out = int(np.floor((signal.shape[1] - 1 - start) / ratio)) + 1
    out = np.zeros((signal.shape[0], n_out), complex)
    half = RESAMPLE_HALF
    padded = np.concatenate([np.zeros((signal.shape[0], half), complex), signal,
                             np.zeros((signal.shape[0], half + 1), complex)], axis=1)
    real = np.lib.stride_tricks.sliding_window_view(np.ascontiguousarray(padded.real), 2 * half,
                                                    axis=1)
    imag = np.lib.stride_tricks.sliding_window_view(np.ascontiguousarray(padded.imag), 2 * half,
                                                    axis=1)
    taps = np.arange(-half + 1, half + 1)
    sign = np.where(taps % 2 == 0, -1.0, 1.0)
    chunk = 1024
    for first in range(0, n_out, chunk):
        n = np.arange(first, min(first + chunk, n_out))
        t = start + n * ratio
        base = np.floor(t).astype(np.int64)
        frac = t - base
        x = taps[None, :] - frac[:, None]

        # sin(pi (j - f)) is -(-1)^j sin(pi f), one sine for each output sample
        zero = x == 0.0
        denominator = np.pi * x
        denominator[zero] = 1.0
        kernel = np.sin(np.pi * frac)[:, None] * sign / denominator
        kernel[zero] = 1.0
        kernel *= _kaiser(x / half, KAISER_BETA)

        # Runs of outputs whose windows step by one input sample, taken as views
        begin = base + 1
        edges = [0, *(np.flatnonzero(np.diff(begin - n)) + 1).tolist(), len(n)]
        for low, high in zip(edges[:-1], edges[1:]):
            span = slice(begin[low], begin[low] + high - low)
            part = slice(first + low, first + high)
            out.real[:, part] = np.einsum("anj,nj->an", real[:, span], kernel[low:high])
            out.imag[:, part] = np.einsum("anj,nj->an", imag[:, span], kernel[low:high])
    return out


def _bessel_i0(quarter_square):
    """I0(z) from z^2 / 4 up to 16, by its power series."""
    total = np.full_like(quarter_square, I0_SERIES[-1])
    for coefficient in I0_SERIES[-2::-1]:
        total *= quarter_square
        total += coefficient
    return total


def _kaiser(x, beta):
    # I0 of beta sqrt(1 - x^2) takes no square root through the series in z^2 / 4
    square = x * x
    inside = square <= 1.0
    quarter_square = np.clip(1.0 - square, 0.0, None) * (beta * beta / 4.0)
    window = _bessel_i0(quarter_square) / _bessel_i0(np.array(beta * beta / 4.0))
    return np.where(inside, window, 0.0)


def rotate(signal, cfo_hz, sample_rate, first_index=0):
    n = np.arange(signal.shape[1]) + first_index
    return signal * np.exp(2j * np.pi * cfo_hz / sample_rate * n)[None, :]


def awgn(rng, shape, variance):
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * np.sqrt(variance / 2.0)


def quantize(signal, gain):
    """Scale and round to 12-bit I and Q; returns the integers and the clip count."""
    scaled = signal * gain
    re = np.rint(scaled.real)
    im = np.rint(scaled.imag)
    clipped = int(np.sum(np.abs(re) > SAMPLE_MAX) + np.sum(np.abs(im) > SAMPLE_MAX) +
                  np.sum(re < -FULL_SCALE) + np.sum(im < -FULL_SCALE))
    re = np.clip(re, -FULL_SCALE, SAMPLE_MAX)
    im = np.clip(im, -FULL_SCALE, SAMPLE_MAX)
    return (re + 1j * im), clipped


def level_gain(power, level_dbfs):
    """Gain that puts a mean complex power at level_dbfs, 0 dBFS being 2048^2."""
    return np.sqrt(FULL_SCALE ** 2 * 10.0 ** (level_dbfs / 10.0) / power)


def valid_pattern(n_cycles, per_9):
    c = np.arange(n_cycles)
    return ((c + 1) * per_9 // 9) > (c * per_9 // 9)


def cycles_for(n_samples, per_9):
    """Cycles needed so that the valid pattern carries n_samples."""
    cycles = (n_samples * 9 + per_9 - 1) // per_9
    while valid_pattern(cycles, per_9).sum() < n_samples:
        cycles += 1
    return cycles


def noise_variance(signal_power, snr_db, num):
    """Noise per sample for a per-tone SNR over the occupied tones."""
    return signal_power * num.n_fft / (num.n_occ * 10.0 ** (snr_db / 10.0))


def segment_variance(ppdus, starts, powers, snr_db, num, n_samples, ratio):
    """Noise per sample at one SNR per PPDU over that PPDU's own power.

    Each PPDU's noise starts at the end of the PPDU before it (the first's at
    sample 0), so the gap ahead of a PPDU carries its noise.
    """
    edges = [0] + [int(round((starts[index] + ppdus[index].length) / ratio))
                   for index in range(len(ppdus) - 1)] + [n_samples]
    variance = np.empty(n_samples)
    for index, (first, last) in enumerate(zip(edges[:-1], edges[1:])):
        variance[first:last] = noise_variance(powers[index], snr_db[index], num)
    return variance


def front_end(ppdus, rng, channels, gaps_us, lead_us=8.0, tail_us=8.0, cfo_hz=0.0,
              offset_ppm=0.0, snr_db=40.0, level_dbfs=-15.0, dead=(), truncate=None,
              tap_spacing=1, preamble_dbfs=None, noise_lsb=None):
    """Run PPDUs through channels and the front end into one 12-bit sample stream.

    channels holds one tap array or FadingTaps per PPDU, gaps_us the gap after each PPDU,
    cfo_hz one value or one per PPDU, truncate a per-PPDU count of samples kept
    (None keeps all). Returns the samples (4, n) as complex integers and the truth.
    preamble_dbfs puts the preamble (STF and LTF) of every PPDU at that level on
    each antenna in place of level_dbfs, and noise_lsb then gives the noise in LSB
    rms per antenna in place of snr_db. With preamble_dbfs, snr_db may also hold
    one SNR per PPDU (segment_variance).
    """
    if noise_lsb is not None and preamble_dbfs is None:
        raise ValueError("noise in LSB needs the preamble level")
    if np.ndim(snr_db) and preamble_dbfs is None:
        raise ValueError("an SNR per PPDU needs the preamble level")
    num = air.NUMEROLOGY[ppdus[0].bw_mhz]
    fs = num.sample_rate
    cfos = np.broadcast_to(np.asarray(cfo_hz, dtype=float), (len(ppdus),))
    truncate = truncate or [None] * len(ppdus)

    # Place PPDUs on the transmitter's time axis
    starts = []
    position = int(round(lead_us * 1e-6 * fs))
    for index, ppdu in enumerate(ppdus):
        starts.append(position)
        position += ppdu.length + int(round(gaps_us[index] * 1e-6 * fs))
    total = position + int(round(tail_us * 1e-6 * fs))

    clean = np.zeros((4, total), complex)
    powers = []
    truths = []
    for index, ppdu in enumerate(ppdus):
        if isinstance(channels[index], FadingTaps):
            received = channels[index].apply(ppdu.waveform, starts[index], tap_spacing)
        else:
            received = apply_taps(ppdu.waveform, channels[index], tap_spacing)
        received = rotate(received, cfos[index], fs, starts[index])
        if preamble_dbfs is not None:
            preamble = received[:, :ppdu.t0 + 2 * num.n_fft]
            received *= preamble_gain(preamble, preamble_dbfs)[:, None]
        if truncate[index] is not None:
            received[:, truncate[index]:] = 0.0
        end = min(total, starts[index] + received.shape[1])
        clean[:, starts[index]:end] += received[:, :end - starts[index]]
        live = [a for a in range(4) if a not in dead]
        powers.append(np.mean(np.abs(received[live, :ppdu.length]) ** 2))
        truths.append({"start": starts[index], "cfo_hz": cfos[index]})
    for antenna in dead:
        clean[antenna, :] = 0.0

    # Receiver clock
    ratio = 1.0 + offset_ppm * 1e-6
    clean = resample(clean, offset_ppm)
    signal_power = float(np.mean(powers))
    if noise_lsb is not None:
        variance = noise_lsb ** 2
    elif np.ndim(snr_db):
        variance = segment_variance(ppdus, starts, powers, snr_db, num, clean.shape[1], ratio)
    else:
        variance = noise_variance(signal_power, snr_db, num)
    noisy = clean + awgn(rng, clean.shape, variance)
    gain = 1.0 if preamble_dbfs is not None else level_gain(signal_power + variance, level_dbfs)
    samples, clipped = quantize(noisy, gain)

    for index, ppdu in enumerate(ppdus):
        truth = truths[index]
        t0_tx = starts[index] + ppdu.t0
        truth["t0"] = int(round(t0_tx / ratio))
        truth["t0_exact"] = t0_tx / ratio
        truth["last"] = int(np.floor((t0_tx + ppdu.end - 1) / ratio))
        truth["cfo"] = cfos[index] * ratio / fs
    info = {"gain": gain, "noise_variance": variance * gain ** 2,
            "signal_power": signal_power * gain ** 2, "clipped": clipped,
            "offset_ppm": offset_ppm}
    return samples, truths, info

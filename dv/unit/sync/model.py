"""Preamble builder and golden model of the packet detector and fine timing."""
import numpy as np

MODES = {0: (512, 241), 1: (1024, 481), 2: (2048, 961)}
RATE = {0: 2, 1: 4, 2: 8}
FS = {0: 80e6, 1: 160e6, 2: 320e6}
TAPS = 64
PHASE_BITS = 8
TURN_BITS = 12
SAFE_TONES = 7
BACK_SPAN = 4


def lfsr_bits(width, taps, count):
    state = (1 << width) - 1
    bits = np.zeros(count, dtype=int)
    for i in range(count):
        bit = ((state >> taps[0]) ^ (state >> taps[1])) & 1
        bits[i] = bit
        state = ((state << 1) | bit) & ((1 << width) - 1)
    return bits


def occupied(k_max):
    return np.array([k for k in range(-k_max, k_max + 1) if abs(k) >= 2])


def ltf_freq(n_fft, k_max):
    tones = occupied(k_max)
    spectrum = np.zeros(n_fft, dtype=complex)
    spectrum[tones % n_fft] = 1 - 2 * lfsr_bits(9, (8, 4), len(tones))
    return spectrum


def stf_freq(n_fft, k_max):
    tones = np.array([k for k in occupied(k_max) if k % 16 == 0])
    bits = lfsr_bits(9, (8, 4), 2 * len(tones))
    spectrum = np.zeros(n_fft, dtype=complex)
    spectrum[tones % n_fft] = ((1 - 2 * bits[0::2]) + 1j * (1 - 2 * bits[1::2])) / np.sqrt(2)
    return spectrum


def to_time(spectrum):
    n_fft = len(spectrum)
    return np.fft.ifft(spectrum) * n_fft


def unit_power(signal):
    return signal / np.sqrt(np.mean(np.abs(signal) ** 2))


def preamble(bw, rng):
    """STF, LTF with its guard, and a random BPSK symbol with CP 1/4, from chain 0."""
    n_fft, k_max = MODES[bw]
    stf = unit_power(to_time(stf_freq(n_fft, k_max)))
    ltf = unit_power(to_time(ltf_freq(n_fft, k_max)))
    hdr_spec = np.zeros(n_fft, dtype=complex)
    tones = occupied(k_max)
    hdr_spec[tones % n_fft] = 1 - 2 * rng.integers(0, 2, len(tones))
    hdr = unit_power(to_time(hdr_spec))
    quarter = n_fft // 4
    return np.concatenate([stf, ltf[-quarter:], ltf, ltf, hdr[-quarter:], hdr])


def ltf_phases(bw):
    """Phases of the first 64 LTF samples in 2^-8 turn, rounded within the sample's quadrant."""
    n_fft, k_max = MODES[bw]
    head = to_time(ltf_freq(n_fft, k_max))[:TAPS]
    steps = 1 << PHASE_BITS
    exact = np.angle(head) / (2 * np.pi) % 1.0
    low = np.floor(exact * 4).astype(int) * (steps // 4)
    return np.clip(np.round(exact * steps).astype(int) % steps, low, low + steps // 4 - 1)


def ltf_reference(bw, coarse):
    """Sign-quantized reference as +-1 +- j: 64 samples turned by the coarse CFO, or near the
    CFO wrap the first N/32 samples unturned."""
    n_fft = MODES[bw][0]
    log2_n = n_fft.bit_length() - 1
    step = signed32(coarse) >> (32 - TURN_BITS)
    limit = SAFE_TONES << (TURN_BITS - log2_n)
    turned = -limit <= step <= limit
    j = np.arange(TAPS)
    phi = ((ltf_phases(bw) << (TURN_BITS - PHASE_BITS)) + j * (step if turned else 0)) % (1 << TURN_BITS)
    quadrant = phi >> (TURN_BITS - 2)
    ref = np.where((quadrant == 1) | (quadrant == 2), -1, 1) + 1j * np.where(quadrant >= 2, -1, 1)
    return ref if turned else ref[: n_fft // 32]


def wrap32(value):
    return int(value) & 0xFFFFFFFF


def signed32(value):
    value = int(value) & 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


def angle16(z):
    """Angle in 2^16 per turn, rounded and wrapped to 16 bits signed."""
    value = int(np.round(np.angle(z) / (2 * np.pi) * 65536))
    return ((value + 32768) % 65536) - 32768


def lag_sums(samples, mask, bw):
    """Correlation at lag N/16 and power, each summed over the last N/16 samples and the antennas."""
    lag = MODES[bw][0] // 16
    x = samples * np.array([(mask >> a) & 1 for a in range(4)])[None, :]
    old = np.zeros_like(x)
    old[lag:] = x[:-lag]
    corr = np.sum(x * np.conj(old), axis=1)
    power = np.sum(np.abs(x) ** 2, axis=1)
    return np.convolve(corr, np.ones(lag))[: len(corr)], np.convolve(power, np.ones(lag))[: len(power)]


def coarse_cfo(corr_sum, bw, index):
    log2_n = MODES[bw][0].bit_length() - 1
    return wrap32(angle16(corr_sum[index]) << (20 - log2_n))


def detector(samples, mask, bw, thresh, plateau):
    """Streaming detector model. samples: (n, 4) complex integers. Returns (index, coarse CFO) or None."""
    n_fft = MODES[bw][0]
    lag = n_fft // 16
    log2_n = n_fft.bit_length() - 1
    corr_sum, power_sum = lag_sums(samples, mask, bw)
    plateau_samples = plateau << (log2_n - 7)
    run = 0
    for n in range(len(samples)):
        above = n >= 2 * lag - 1 and abs(corr_sum[n]) * 65536 >= thresh * power_sum[n]
        if not above:
            run = 0
            continue
        if run >= plateau_samples:
            return n, coarse_cfo(corr_sum, bw, n)
        run += 1
    return None


def fine_timing(samples, mask, bw, det_index, window, coarse):
    """Fine timing model. Returns (found, T0 index, total CFO) with indices into samples."""
    n_fft = MODES[bw][0]
    log2_n = n_fft.bit_length() - 1
    ref = ltf_reference(bw, coarse)
    taps = len(ref)
    x = samples * np.array([(mask >> a) & 1 for a in range(4)])[None, :]
    count = len(x) - taps + 1
    vec = np.zeros((count, 4), dtype=complex)
    for k in range(taps):
        vec += x[k:k + count] * np.conj(ref[k])
    metric = np.sum(np.abs(vec), axis=1)

    win_end = det_index + (window << (log2_n - 6))
    peak_val, peak_pos, early = 0.0, None, None
    threshold = 0.0
    for label in range(det_index, count):
        value = metric[label]
        if label < win_end and value > peak_val:
            peak_val, peak_pos, early = value, label, None
            threshold = peak_val * 9 / 16
            continue
        if peak_pos is None:
            if label >= win_end:
                return False, None, None
            continue
        if label >= peak_pos + n_fft - BACK_SPAN and early is None and value >= threshold:
            early = label - n_fft
        if label == peak_pos + n_fft:
            if not (4 * value >= 3 * peak_val and 3 * value <= 4 * peak_val):
                return False, None, None
            z = np.sum(vec[label] * np.conj(vec[peak_pos]))
            fine = signed32(angle16(z) << (16 - log2_n))
            diff = (fine - coarse) & 0xFFFFFFFF
            width = 32 - log2_n
            wrapped = diff & ((1 << width) - 1)
            if wrapped >> (width - 1):
                wrapped -= 1 << width
            t0 = early if early is not None else peak_pos
            return True, t0, wrap32(coarse + wrapped)
    return False, None, None

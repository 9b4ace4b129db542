"""Preamble builder and golden model of the packet detector and fine timing."""
import numpy as np

MODES = {0: (512, 241), 1: (1024, 481), 2: (2048, 961)}
RATE = {0: 2, 1: 4, 2: 8}
FS = {0: 80e6, 1: 160e6, 2: 320e6}
TAPS = 256
PHASE_BITS = 8
TURN_BITS = 14
SAFE_TONES = 7
RUN_MARGIN_32 = 3
# Detector power floor, mean power per sample over the lag
POWER_FLOOR = 64
# Energy window in labels (the delay-spread limit of CP 1/4 plus one), scale and clip of the rule,
# the latest start after the peak in N/16 and the second reference's first LTF sample in N/8
ENERGY_WINDOW = {0: 114, 1: 227, 2: 454}
SCALE_BITS = 16
CLIP_FLOORS = 2
PEAK_CLIP_DIV = 16
LATE_STARTS_16 = 1
SECOND_REF_8 = 1
# Dense runs of N/64 labels: a clipped square counts where the run around it holds D(A)/32 of a
# floor per label, by the number of active antennas. The choice keeps 31/32 of the largest
# energy at 80 and 160 MHz, 15/16 at 320.
RUN_64 = 1
DENSE_NUM = {1: 16, 2: 8, 3: 5, 4: 3}
DENSE_DEN = 32
CHOICE = {0: (31, 32), 1: (31, 32), 2: (15, 16)}
# Level test: q[p] 2^(2 sh) N must reach this many times A P, and floor test: q[p] must reach
# this many floors F
LEVEL_SCALE = 512
CLEAR_FLOORS = 2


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


def second_offset(bw):
    """First LTF sample of the second reference."""
    return SECOND_REF_8 * MODES[bw][0] // 8


def ltf_phases(bw, first=0):
    """Phases of 256 LTF samples from the given one in 2^-8 turn, rounded within the sample's
    quadrant."""
    n_fft, k_max = MODES[bw]
    head = to_time(ltf_freq(n_fft, k_max))[first:first + TAPS]
    steps = 1 << PHASE_BITS
    exact = np.angle(head) / (2 * np.pi) % 1.0
    low = np.floor(exact * 4).astype(int) * (steps // 4)
    return np.clip(np.round(exact * steps).astype(int) % steps, low, low + steps // 4 - 1)


def ltf_reference(bw, coarse, first=0):
    """Sign-quantized reference as +-1 +- j: 256 LTF samples from the given one, each turned by
    the coarse CFO times its tap index."""
    step = signed32(coarse) >> (32 - TURN_BITS)
    j = np.arange(TAPS)
    phi = ((ltf_phases(bw, first) << (TURN_BITS - PHASE_BITS)) + j * step) % (1 << TURN_BITS)
    quadrant = phi >> (TURN_BITS - 2)
    return np.where((quadrant == 1) | (quadrant == 2), -1, 1) + 1j * np.where(quadrant >= 2, -1, 1)


def wrap_hypothesis(bw, coarse):
    """Near the CFO wrap, the other side of the wrap: its offset from the coarse CFO as an NCO
    step, and the two references of that hypothesis. Otherwise None."""
    n_fft = MODES[bw][0]
    log2_n = n_fft.bit_length() - 1
    step = signed32(coarse) >> (32 - TURN_BITS)
    limit = SAFE_TONES << (TURN_BITS - log2_n)
    if -limit <= step <= limit:
        return None
    # The reference turned 16 tones further is approximated by turning each group of N/64
    # samples, a quarter turn per group, and nothing within a group.
    sign = -1 if step > 0 else 1
    group = np.arange(TAPS) // (n_fft // 64)
    turn = 1j ** ((sign * group) % 4)
    second = ltf_reference(bw, coarse, second_offset(bw)) * turn
    return wrap32(sign * (16 << (32 - log2_n))), ltf_reference(bw, coarse) * turn, second


def correlate(x, ref):
    """Correlation per antenna, divided by 4 and rounded down per part as in the correlator."""
    count = len(x) - len(ref) + 1
    vec = np.zeros((count, 4), dtype=complex)
    for k in range(len(ref)):
        vec += x[k:k + count] * np.conj(ref[k])
    return np.floor(vec.real / 4) + 1j * np.floor(vec.imag / 4)


def square_and_floor(metric, peak, bw):
    """q of every label and the floor F of the specification's rule."""
    n_fft = MODES[bw][0]
    shift = max(0, int(np.floor(metric[peak])).bit_length() - SCALE_BITS)
    scaled = np.minimum(np.floor(metric / 2.0 ** shift), 2 ** SCALE_BITS - 1).astype(np.int64)
    square = scaled * scaled
    return square, int(np.sum(square[peak + n_fft // 4:peak + 3 * n_fft // 4])) // (n_fft // 2)


def ratio_in_band(first, second):
    """Whether the second label lies between 1/2 and 2 times the peak."""
    return 2 * second >= first and second <= 2 * first


def peak_loud(metric, peak, bw, mask, power):
    """Whether the peak carries the STF's level: q[p] 2^(2 sh) N >= LEVEL_SCALE A P."""
    n_fft = MODES[bw][0]
    value = int(np.floor(metric[peak]))
    shift = max(0, value.bit_length() - SCALE_BITS)
    square = (value >> shift) ** 2
    return square * 4 ** shift * n_fft >= LEVEL_SCALE * bin(mask).count("1") * int(power)


def peak_clear(metric, peak, bw):
    """Whether the peak stands out of the metric's floor: q[p] >= CLEAR_FLOORS F."""
    square, floor = square_and_floor(metric, peak, bw)
    return int(square[peak]) >= CLEAR_FLOORS * floor


def lesser_square(metric, metric2, peak):
    """q of every label: the smaller of the two metrics, each scaled by the primary peak's bit
    length and saturated to 16 bits, squared."""
    shift = max(0, int(metric[peak]).bit_length() - SCALE_BITS)
    top = (1 << SCALE_BITS) - 1
    first = np.minimum(metric.astype(np.int64) >> shift, top)
    second = np.minimum(metric2.astype(np.int64) >> shift, top)
    lesser = np.minimum(first, second)
    return lesser * lesser


def energy_t0(metric, metric2, peak, bw, mask):
    """T0 by the specification's energy rule around the confirmed peak, on the lesser metric,
    with the gate's share of the mask's active antennas."""
    n_fft = MODES[bw][0]
    width = ENERGY_WINDOW[bw]
    run = RUN_64 * n_fft // 64
    square = lesser_square(metric, metric2, peak)
    floor = int(np.sum(square[peak + n_fft // 4:peak + 3 * n_fft // 4])) // (n_fft // 2)
    clip = max(CLIP_FLOORS * floor, int(square[peak]) // PEAK_CLIP_DIV)
    clipped = np.maximum(square - clip, 0)

    # Gating by the run from M/2 labels before each label to M/2 - 1 after it
    first = peak - width + 1 + n_fft
    last = peak + LATE_STARTS_16 * n_fft // 16 + width - 1 + n_fft
    kept = np.zeros_like(clipped)
    for k in range(first, last + 1):
        dense = int(np.sum(clipped[k - run // 2:k + run // 2]))
        if DENSE_DEN * dense >= DENSE_NUM[bin(mask).count("1")] * run * floor:
            kept[k] = clipped[k]

    starts = range(peak - width + 1, peak + LATE_STARTS_16 * n_fft // 16 + 1)
    energy = [int(np.sum(kept[s + n_fft:s + n_fft + width])) for s in starts]
    best = max(energy)
    if best == 0:
        return peak
    num, den = CHOICE[bw]
    return [s for s, e in zip(starts, energy) if den * e >= num * best][-1]


def last_label(peak, bw):
    """Last label whose second metric the rule reads, on the second copy."""
    n_fft = MODES[bw][0]
    return (peak + n_fft + LATE_STARTS_16 * n_fft // 16 + ENERGY_WINDOW[bw] - 1
            + RUN_64 * n_fft // 128 - 1)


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


def detector(samples, mask, bw, thresh, plateau, arm_at=0):
    """Streaming detector model. samples: (n, 4) complex integers. Returns (index, coarse CFO, run
    end, P) or None. The run end is the first sample after the detection that does not qualify, or
    None, and P is the power sum on the detecting sample. The detector is armed from sample arm_at
    on, and a run counts only armed samples."""
    n_fft = MODES[bw][0]
    lag = n_fft // 16
    log2_n = n_fft.bit_length() - 1
    corr_sum, power_sum = lag_sums(samples, mask, bw)
    plateau_samples = plateau << (log2_n - 7)
    above = np.arange(len(samples)) >= 2 * lag - 1
    above &= np.abs(corr_sum) * 65536 >= thresh * power_sum
    above &= power_sum >= POWER_FLOOR * lag
    run = 0
    for n in range(len(samples)):
        if not above[n] or n < arm_at:
            run = 0
            continue
        if run >= plateau_samples:
            ends = np.flatnonzero(~above[n + 1:])
            run_end = n + 1 + int(ends[0]) if len(ends) else None
            return n, coarse_cfo(corr_sum, bw, n), run_end, int(power_sum[n])
        run += 1
    return None


def search_start(bw, det_index, window, run_end):
    """First label of the search: the end of the detecting run plus 3N/32 when that lies inside the
    window, otherwise the detection."""
    n_fft = MODES[bw][0]
    log2_n = n_fft.bit_length() - 1
    win_end = det_index + (window << (log2_n - 6))
    start = None if run_end is None else run_end + RUN_MARGIN_32 * n_fft // 32
    if start is not None and start < win_end:
        return start
    return det_index


def search(samples, mask, bw, det_index, window, coarse, run_end=None):
    """Peak search of fine timing. Returns (metric, peak, correlations, CFO offset, second
    metric) of the followed hypothesis on the label p + N, or None when the window holds no
    peak. The second metric of label s is that of the second reference's window from sample
    s + N/8 on, zero where the samples end before it."""
    n_fft = MODES[bw][0]
    log2_n = n_fft.bit_length() - 1
    x = samples * np.array([(mask >> a) & 1 for a in range(4)])[None, :]
    refs = [(ltf_reference(bw, coarse), ltf_reference(bw, coarse, second_offset(bw)))]
    offsets = [0]
    other = wrap_hypothesis(bw, coarse)
    if other is not None:
        refs.append((other[1], other[2]))
        offsets.append(other[0])
    vecs = [correlate(x, ref) for ref, _ in refs]
    metrics = [np.sum(np.abs(vec), axis=1) for vec in vecs]
    count = len(metrics[0])
    lag = second_offset(bw)

    # Each hypothesis keeps its own peak, and the larger one is followed to the second peak
    win_end = det_index + (window << (log2_n - 6))
    peak_val = [0.0] * len(vecs)
    peak_pos = [None] * len(vecs)
    for label in range(search_start(bw, det_index, window, run_end), count):
        new_peak = False
        for h, metric in enumerate(metrics):
            if label < win_end and metric[label] > peak_val[h]:
                peak_val[h], peak_pos[h] = metric[label], label
                new_peak = True
        if new_peak:
            continue
        if all(pos is None for pos in peak_pos):
            if label >= win_end:
                return None
            continue
        sel = 1 if len(vecs) == 2 and peak_val[1] > peak_val[0] else 0
        if label == peak_pos[sel] + n_fft:
            metric2 = np.zeros(count)
            metric2[:count - lag] = np.sum(np.abs(correlate(x, refs[sel][1])), axis=1)[lag:]
            return metrics[sel], peak_pos[sel], vecs[sel], offsets[sel], metric2
    return None


def fine_timing(samples, mask, bw, det_index, window, coarse, run_end=None, power=0,
                level_test=True, floor_test=True):
    """Fine timing model. Returns (found, T0 index, total CFO) with indices into samples. power
    is the detector's P on the detecting sample. level_test or floor_test False leaves that test
    out, for picking stimulus only."""
    n_fft = MODES[bw][0]
    log2_n = n_fft.bit_length() - 1
    found = search(samples, mask, bw, det_index, window, coarse, run_end)
    if found is None:
        return False, None, None
    metric, peak, vec, offset, metric2 = found

    # Confirmation by the second copy, the STF's level and the floor
    if not ratio_in_band(metric[peak], metric[peak + n_fft]):
        return False, None, None
    if level_test and not peak_loud(metric, peak, bw, mask, power):
        return False, None, None
    if floor_test and not peak_clear(metric, peak, bw):
        return False, None, None
    # The rule's last label must be one whose second metric the samples hold
    if last_label(peak, bw) + second_offset(bw) >= len(metric):
        return False, None, None

    z = np.sum(vec[peak + n_fft] * np.conj(vec[peak]))
    fine = signed32(angle16(z) << (16 - log2_n))
    base = wrap32(coarse + offset)
    diff = (fine - base) & 0xFFFFFFFF
    width = 32 - log2_n
    wrapped = diff & ((1 << width) - 1)
    if wrapped >> (width - 1):
        wrapped -= 1 << width
    return True, energy_t0(metric, metric2, peak, bw, mask), wrap32(base + wrapped)

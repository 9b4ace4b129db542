"""Double-precision receiver after the specification, with optional quantization points."""
from dataclasses import dataclass, field

import numpy as np

from . import air
from .track import ChannelUpdater, settings as track_settings

REASON_OK = 0
REASON_CRC = 1
REASON_RANGE = 2
REASON_TIMEOUT = 3
REASON_OVERFLOW = 4
REASON_SIG_LOSS = 5

DET_POWER_FLOOR = 64
TAP_MAX = 32767
TAP_MIN = -32768
FT_TAPS = 256
# T0 rule (specification, symbol timing): window of the CP 1/4 delay-spread limit plus one,
# starts up to N/16 after the peak, clip at two floors and at 1/16 of the peak
FT_ENERGY_WINDOW = {80: 114, 160: 227, 320: 454}
FT_CLIP_FLOORS = 2
FT_CLIP_PEAK = 16
# A label counts only where the clipped squares of the N/64 labels around it reach a share of
# a floor each, in 32nds by the number of active antennas, and T0 is the latest start within
# 31/32 of the largest energy (15/16 at 320 MHz)
FT_DENSE_NUM = {1: 16, 2: 8, 3: 5, 4: 3}
FT_DENSE_DEN = 32
FT_CHOICE = {80: (31, 32), 160: (31, 32), 320: (15, 16)}
FT_SAFE_TONES = 7
# The peak's scaled square times 2^(2 sh) N must reach this many times A P, and the scaled
# square itself this many floors (specification, symbol timing)
FT_LEVEL_SCALE = 512
FT_CLEAR_FLOORS = 2

DEFAULT_OPTIONS = {
    "ant_mask": 0xF,
    "llr_shift": 4,
    "smooth": "auto",           # True, False or "auto" (bypass on low ramp coherence)
    "smooth_thresh": 13107,     # bypass when 1 - rho exceeds this over 2^16
    "det_threshold": 0.5,       # DET_THRESH over 2^16
    "det_plateau": 24,          # DET_PLATEAU, N/128 samples
    "ft_window": 77,            # FT_WINDOW, N/64 samples
    "loss_shift": 3,
    "fft_sqnr_db": None,        # white noise added to the bins
    "fft_scale": None,          # bins rounded to 16 bits after this gain
    "weight_bits": None,        # G mantissa bits per tone and stream
    "q8": False,                # round equalized tones to the Q8 grid
    "tap_limit": True,          # saturate equalized tones to the tap's 16 bits
    "midambles": True,          # False keeps the preamble's weights through a midamble
    "track": None,              # decision-directed update settings (track.settings)
}


@dataclass
class RxPpdu:
    t0: int
    cfo: float                  # cycles per sample, integer offset included
    icfo: int
    rssi_qdb: int
    reason: int
    hdr_bits: np.ndarray
    fields: dict
    sigma2: float = 0.0         # noise variance of both weight passes
    hdr_x: np.ndarray = None    # (n_data,) equalized HDR data tones
    hdr_soft: np.ndarray = None
    hdr_sinr: np.ndarray = None
    x: np.ndarray = None        # (n_sym, n_ss, n_data) unit-power equalized data tones
    sinr: np.ndarray = None     # (n_ss, n_data) of the preamble's MIMO pass
    sinr_sym: np.ndarray = None  # (n_sym, n_ss, n_data) of the pass each symbol used
    soft: np.ndarray = None     # (n_sym, n_ss, n_data * m) soft bits before saturation
    margin: np.ndarray = None   # distance of each bit's tone from its decision boundary
    llr: np.ndarray = None      # saturated 8-bit soft bits
    snr_qdb: list = field(default_factory=lambda: [0, 0, 0, 0])
    info: dict = field(default_factory=dict)


# Soft demapping
def axis_soft(values, a, scale):
    """Max-log distance difference per axis bit: min over b=1 minus min over b=0."""
    levels = (2.0 * np.arange(2 ** a) - (2 ** a - 1)) * scale
    bits = air.level_bits(a)
    values = np.ascontiguousarray(values)
    cell = np.searchsorted(levels, values)
    out = np.empty(values.shape + (a,))
    for t in range(a):
        ones = bits[:, t] == 1
        out[..., t] = (nearest_distance(values, cell, levels, ones)
                       - nearest_distance(values, cell, levels, ~ones))
    return out


def nearest_distance(values, cell, levels, members):
    """Squared distance to the nearest level among members.

    A value in cell c lies above level c - 1 and at or below level c, so the
    nearest member is the last one up to c - 1 or the first one from c on.
    """
    index = np.flatnonzero(members)
    below = np.searchsorted(index, np.arange(len(levels) + 1)) - 1
    above = np.minimum(below + 1, len(index) - 1)
    below = np.maximum(below, 0)
    return np.minimum((values - levels[index[below]][cell]) ** 2,
                      (values - levels[index[above]][cell]) ** 2)


def demap(x, m):
    """Distance differences (..., n_tones * m) in transmitted bit order."""
    scale = air.constellation_scale(m)
    if m == 1:
        return axis_soft(x.real, 1, scale)[..., 0], scale
    a = m // 2
    real = axis_soft(x.real, a, scale)
    imag = axis_soft(x.imag, a, scale)
    both = np.concatenate([real, imag], axis=-1)
    return both.reshape(x.shape[:-1] + (x.shape[-1] * m,)), scale


def soft_bits(x, sinr, m, llr_shift):
    """Soft bits of the specification's formula, unsaturated, plus boundary margins."""
    diff, scale = demap(x, m)
    per_tone = np.repeat(sinr, m, axis=-1)
    soft = 2.0 ** llr_shift / 16.0 * per_tone * diff
    margin = np.abs(diff) / (4.0 * scale)
    return soft, margin


def saturate(soft):
    return np.clip(np.rint(soft), -127, 127).astype(np.int64)


# Acquisition
def detect(samples, num, options, start):
    """First detection at or after start: (index, coarse CFO, end of the detecting run, power)
    or None.

    The run end is the first sample after the detection that no longer qualifies, or None.
    The power is P on the detecting sample, the sum of |x|^2 over the last N/16 samples and
    the active antennas.
    """
    lag = num.n_fft // 16
    plateau = options["det_plateau"] * num.n_fft // 128
    base = max(0, start - 2 * lag)
    x = samples[active(options), base:]
    if x.shape[1] < 2 * lag + plateau:
        return None
    products = np.zeros(x.shape[1], complex)
    products[lag:] = np.sum(x[:, lag:] * np.conj(x[:, :-lag]), axis=0)
    energy = np.sum(np.abs(x) ** 2, axis=0)
    corr = running_sum(products, lag)
    power = running_sum(energy, lag)
    above = (np.abs(corr) >= options["det_threshold"] * power) & (power >= DET_POWER_FLOOR * lag)
    above[:2 * lag - 1] = False

    # A run reports once, at its sample with plateau qualifying samples before it,
    # or at the first armed sample after that
    edges = np.diff(np.concatenate([[0], above.astype(np.int8), [0]]))
    for first, end in zip(np.flatnonzero(edges == 1), np.flatnonzero(edges == -1)):
        detected = max(first + plateau, start - base)
        if detected < end:
            cfo = np.angle(corr[detected]) / (2.0 * np.pi * lag)
            run_end = base + int(end) if end < len(above) else None
            return base + int(detected), cfo, run_end, float(power[detected])
    return None


def running_sum(values, length):
    total = np.cumsum(values)
    total[length:] = total[length:] - total[:-length]
    return total


def derotate(samples, cfo, origin):
    n = np.arange(samples.shape[1]) - origin
    return samples * np.exp(-2j * np.pi * cfo * n)[None, :]


def ltf_symbol(num):
    ltf = np.zeros(num.n_fft, complex)
    ltf[num.bins(num.occupied)] = air.ltf_values(num.bw_mhz)
    return np.fft.ifft(ltf) * num.n_fft


def quadrant(values):
    return np.where(values.real >= 0, 1.0, -1.0) + 1j * np.where(values.imag >= 0, 1.0, -1.0)


def ref2_offset(num):
    """First LTF sample of the second timing reference."""
    return num.n_fft // 8


def timing_references(num, coarse_cfo):
    """Quadrant references of the coarse CFO and, near the wrap, of its other side.

    Returns a list of (reference, second reference, CFO of the hypothesis), the
    coarse one first. The second reference holds the LTF samples from N/8 on,
    turned the same way.
    """
    taps = np.arange(FT_TAPS)
    spin = np.exp(2j * np.pi * coarse_cfo * taps)
    first = ref2_offset(num)
    ltf = ltf_symbol(num)
    primary = quadrant(ltf[:FT_TAPS] * spin)
    second = quadrant(ltf[first:first + FT_TAPS] * spin)
    references = [(primary, second, coarse_cfo)]
    if abs(coarse_cfo) * num.n_fft > FT_SAFE_TONES:
        sign = -1 if coarse_cfo > 0 else 1
        quarters = (sign * (taps // (num.n_fft // 64))) % 4
        references.append((primary * 1j ** quarters, second * 1j ** quarters,
                           coarse_cfo + sign * 16.0 / num.n_fft))
    return references


def correlations(samples, reference, ants):
    """Y[a, s] = sum over j of x[a, s + j] conj(r[j]) for every full window, over 4."""
    kernel = np.conj(reference[::-1])
    y = np.array([convolve_valid(samples[a], kernel) for a in ants])
    return np.floor(np.rint(y.real) / 4.0) + 1j * np.floor(np.rint(y.imag) / 4.0)


def convolve_valid(signal, kernel):
    """The 'valid' part of a linear convolution, by the FFT.

    The samples are integers and the reference is +-1 +-j, so every product sum
    is a Gaussian integer that the rounding in correlations() recovers exactly,
    whatever the FFT's length and rounding.
    """
    full = len(signal) + len(kernel) - 1
    size = 1 << (full - 1).bit_length()
    product = np.fft.fft(signal, size) * np.fft.fft(kernel, size)
    return np.fft.ifft(product, size)[len(kernel) - 1:len(signal)]


def fine_timing(samples, num, options, detected, coarse_cfo, run_end=None, power=0.0):
    """T0 and total CFO after a detection; None for a false alarm.

    power is the detector's P on the detecting sample.
    """
    n_fft = num.n_fft
    ants = active(options)
    first = detected
    window_end = detected + options["ft_window"] * n_fft // 64
    if run_end is not None and run_end + 3 * n_fft // 32 < window_end:
        first = run_end + 3 * n_fft // 32
    lag = ref2_offset(num)
    last = (window_end + n_fft + n_fft // 16 + FT_ENERGY_WINDOW[num.bw_mhz] + n_fft // 128 + lag
            + FT_TAPS)
    if last > samples.shape[1]:
        return None

    # Peak of each hypothesis in the window, the larger one followed (the coarse one on a tie)
    best = None
    for reference, second, cfo in timing_references(num, coarse_cfo):
        y = correlations(samples[:, :last], reference, ants)
        metric = np.sum(np.abs(y), axis=0)
        peak = first + int(np.argmax(metric[first:window_end]))
        if best is None or metric[peak] > best["metric"][best["peak"]]:
            best = {"y": y, "metric": metric, "peak": peak, "cfo": cfo, "second": second}
    metric, peak = best["metric"], best["peak"]
    # Second metric, labelled by the primary's window start
    y2 = correlations(samples[:, :last], best["second"], ants)
    metric2 = np.zeros_like(metric)
    metric2[:len(metric) - lag] = np.sum(np.abs(y2), axis=0)[lag:]
    if metric[peak] <= 0.0:
        return None

    # Confirmation by the second LTF copy, with the peak at the STF's level and clear of
    # the floor
    second = metric[peak + n_fft]
    if not 0.5 * metric[peak] <= second <= 2.0 * metric[peak]:
        return None
    if not peak_loud(metric, peak, num, len(ants), power):
        return None
    if not peak_clear(metric, peak, num):
        return None
    t0 = earliest_path(metric, metric2, peak, num, len(ants))

    # Fine CFO between the two peaks, resolved within half a tone of the hypothesis
    z = np.sum(best["y"][:, peak + n_fft] * np.conj(best["y"][:, peak]))
    fine = np.angle(z) / (2.0 * np.pi * n_fft)
    tone = 1.0 / n_fft
    offset = (fine - best["cfo"] + tone / 2.0) % tone - tone / 2.0
    return t0, best["cfo"] + offset, peak


def scaled_square(metric, peak):
    """q of every label: the metric scaled to 16 bits by the peak's bit length, squared."""
    shift = max(0, int(metric[peak]).bit_length() - 16)
    scaled = np.minimum(np.floor(metric / 2.0 ** shift), 65535.0)
    return scaled ** 2


def metric_floor(square, peak, n_fft):
    """F, the mean of q over the N/2 labels from p + N/4, rounded down."""
    return np.floor(np.sum(square[peak + n_fft // 4:peak + 3 * n_fft // 4]) / (n_fft // 2))


def peak_clear(metric, peak, num):
    """Whether q[p] reaches FT_CLEAR_FLOORS times the floor."""
    square = scaled_square(metric, peak)
    return square[peak] >= FT_CLEAR_FLOORS * metric_floor(square, peak, num.n_fft)


def peak_loud(metric, peak, num, n_active, power):
    """Whether q[p] 2^(2 sh) N reaches FT_LEVEL_SCALE A P."""
    shift = max(0, int(metric[peak]).bit_length() - 16)
    square = (int(metric[peak]) >> shift) ** 2
    return (square << (2 * shift)) * num.n_fft >= FT_LEVEL_SCALE * n_active * int(power)


def earliest_path(metric, metric2, peak, num, n_active):
    """T0 by the energy of the lesser of the two metrics on the second LTF copy.

    Each label keeps the smaller scaled value of the two references, so that a
    correlator sidelobe of one reference is cut by the other. A clipped square
    counts only inside a run of N/64 labels that holds FT_DENSE_NUM[A]/32 of a
    floor per label, which drops lone sidelobes and noise peaks; with fewer
    antennas the metric of noise spreads wider, so the share is larger. The window holds the CP 1/4
    delay-spread limit plus one labels, and its start runs from W - 1 labels
    before the peak to N/16 after it.
    """
    n_fft = num.n_fft
    width = FT_ENERGY_WINDOW[num.bw_mhz]
    run = n_fft // 64
    shift = max(0, int(metric[peak]).bit_length() - 16)
    lesser = np.minimum(np.minimum(np.floor(metric / 2.0 ** shift),
                                   np.floor(metric2 / 2.0 ** shift)), 65535.0)
    square = lesser ** 2

    # Clip at twice the floor between the copies, at least 1/16 of the peak
    floor = metric_floor(square, peak, n_fft)
    clip = max(FT_CLIP_FLOORS * floor, np.floor(square[peak] / FT_CLIP_PEAK))

    # Clipped squares of the second copy's span, with N/128 labels on each side for the runs
    first = peak - width + 1
    last = peak + n_fft // 16 + width - 1
    span = square[first + n_fft - run // 2:last + n_fft + run // 2]
    clipped = np.maximum(span - clip, 0.0)
    sums = np.concatenate([[0.0], np.cumsum(clipped)])
    runs = sums[run:] - sums[:-run]
    kept = np.where(FT_DENSE_DEN * runs >= FT_DENSE_NUM[n_active] * run * floor,
                    clipped[run // 2:len(clipped) - run // 2 + 1], 0.0)[:last - first + 1]

    # Window energy of each start, the latest one near the largest
    total = np.concatenate([[0.0], np.cumsum(kept)])
    energy = total[width:] - total[:-width]
    if energy.max() <= 0.0:
        return peak
    num_, den = FT_CHOICE[num.bw_mhz]
    starts = np.arange(first, peak + n_fft // 16 + 1)
    chosen = starts[den * energy >= num_ * energy.max()]
    return int(chosen[-1])


def active(options):
    return [a for a in range(4) if (options["ant_mask"] >> a) & 1]


# Frequency domain
class Windows:
    """FFT windows of one PPDU, derotated by its CFO from T0."""

    def __init__(self, samples, num, t0, cfo, options):
        self.samples = samples
        self.num = num
        self.t0 = t0
        self.cfo = cfo
        self.options = options
        self.shift = 0
        self.rng = np.random.default_rng(12345)

    def bins(self, useful_start):
        n_fft = self.num.n_fft
        begin = self.t0 + useful_start - self.num.backoff
        chunk = self.samples[:, begin:begin + n_fft]
        if chunk.shape[1] < n_fft:
            chunk = np.concatenate([chunk, np.zeros((4, n_fft - chunk.shape[1]))], axis=1)
        phase = np.exp(-2j * np.pi * self.cfo * (np.arange(n_fft) + begin - self.t0))
        spectrum = np.fft.fft(chunk * phase[None, :], axis=1)
        spectrum[[a for a in range(4) if a not in active(self.options)], :] = 0.0
        return self.quantize(spectrum)

    def quantize(self, spectrum):
        if self.options["fft_sqnr_db"] is not None:
            power = np.mean(np.abs(spectrum) ** 2, axis=1, keepdims=True)
            variance = power * 10.0 ** (-self.options["fft_sqnr_db"] / 10.0)
            spectrum = spectrum + (self.rng.standard_normal(spectrum.shape) +
                                   1j * self.rng.standard_normal(spectrum.shape)) * np.sqrt(variance / 2)
        if self.options["fft_scale"] is not None:
            scaled = spectrum * self.options["fft_scale"]
            scaled = np.clip(np.rint(scaled.real), -32768, 32767) + 1j * np.clip(np.rint(scaled.imag), -32768, 32767)
            spectrum = scaled / self.options["fft_scale"]
        return spectrum

    def tones(self, useful_start, tones):
        spectrum = self.bins(useful_start)
        return spectrum[:, self.num.bins(np.asarray(tones) + self.shift)]


def integer_cfo(y1, num):
    """Tone shift of LTF1 among -16, 0, +16, its winning correlation and the energy under it.

    y1 holds LTF1 on tones -k_max - 16 .. k_max + 16.
    """
    tones = np.arange(-num.k_max - 16, num.k_max + 17)
    occ = num.occupied
    pairs = occ[:-1][np.diff(occ) == 1]
    reference = air.ltf_at(num.bw_mhz, pairs) * air.ltf_at(num.bw_mhz, pairs + 1)
    best = None
    for shift in (0, -16, 16):
        first = pairs + shift - tones[0]
        value = np.sum(y1[:, first] * np.conj(y1[:, first + 1]) * reference[None, :])
        metric = abs(value.real) + abs(value.imag)
        if best is None or metric > best[0]:
            energy = np.sum(np.abs(y1[:, occ + shift - tones[0]]) ** 2)
            best = (metric, shift, value, energy)
    return best[1], best[2], best[3]


def ltf_phase_slope(y1, y2, num):
    """Common phase and slope per tone between the LTF copies.

    They come from sum Z[k] Z[-k] and sum Z[k] Z*[k - D] over the upper half band.
    """
    occ = num.occupied
    z = dict(zip(occ.tolist(), np.sum(y2 * np.conj(y1), axis=0)))
    upper = occ[occ > 0]
    distance = num.k_max + 2
    mirror = sum(z[k] * z[-k] for k in upper.tolist())
    shifted = sum(z[k] * np.conj(z[k - distance]) for k in upper.tolist() if k - distance in z)
    return np.angle(mirror) / 2.0, np.angle(shifted) / distance


def end_tones(num):
    return [-num.k_max, -2, 2, num.k_max]


def smooth(h, num, enabled):
    """Weights 1/4, 1/2, 1/4 over the occupied tones, the end tones of each half band unsmoothed."""
    if not enabled:
        return h
    occ = num.occupied
    inner = np.flatnonzero(~np.isin(occ, end_tones(num)))
    out = h.copy()
    out[..., inner] = 0.25 * h[..., inner - 1] + 0.5 * h[..., inner] + 0.25 * h[..., inner + 1]
    return out


def predicted_phase(prior, offset, tones, n_fft):
    """Phase of tone k in the window at offset t relative to an estimate referred to N/2."""
    elapsed = offset - n_fft / 2.0
    return prior["omega"] * elapsed + (prior["ramp"] + prior["eps"] * elapsed) * np.asarray(tones)


PILOT_STEP = 30


def wrap(angle):
    return (angle + np.pi) % (2.0 * np.pi) - np.pi


def track(x, pilots, expected, tones, sinr):
    """Correction angles for tones from the prior-free pilots x (streams, pilots).

    The steps of the specification's pilot tracking: each stream's pilot weighted
    by its own SINR at that tone, so that a pilot on which every stream has faded
    counts less, coarse slope from neighbouring pilots, fine slope from pilots
    half the grid apart, then the common phase.
    """
    weight = np.maximum(np.asarray(sinr, dtype=float), 0.0)
    z = np.sum(weight * expected * x, axis=0)

    count = len(pilots)
    half = count // 2
    later = [p for p in range(1, count) if p != half]
    coarse = np.angle(np.sum(z[later] * np.conj(z[[p - 1 for p in later]]))) / PILOT_STEP
    lag = PILOT_STEP * half + 4
    fine = np.angle(np.sum(z[half:] * np.conj(z[:half])))
    slope = coarse + wrap(fine - lag * coarse) / lag
    common = np.angle(np.sum(z * np.exp(-1j * slope * np.asarray(pilots))))
    return common + slope * np.asarray(tones)


def quantize_weights(g, bits):
    """Round each row of G to a mantissa of bits with one exponent per row."""
    if bits is None:
        return g
    peak = np.max(np.maximum(np.abs(g.real), np.abs(g.imag)), axis=-1, keepdims=True)
    exponent = np.ceil(np.log2(np.maximum(peak, 1e-300)))
    step = 2.0 ** (exponent - (bits - 1))
    return (np.rint(g.real / step) + 1j * np.rint(g.imag / step)) * step


def mmse(h, sigma2, weight_bits=None):
    """Weights (tones, n_ss, rx), unbiasing gains and SINR per tone for H (tones, rx, n_ss)."""
    n_ss = h.shape[2]
    hh = np.conj(np.swapaxes(h, 1, 2))
    p = hh @ h + sigma2 * np.eye(n_ss)[None]
    p_inv = np.linalg.inv(p)
    g = quantize_weights(p_inv @ hh, weight_bits)
    diag = np.real(np.diagonal(p_inv, axis1=1, axis2=2))
    bias = 1.0 - sigma2 * diag
    sinr = 1.0 / (sigma2 * diag) - 1.0
    return g, bias, sinr


def qdb(value):
    return int(np.clip(np.rint(40.0 * np.log10(max(value, 1e-30))), 0, 255))


def q8(x, m, enabled):
    if not enabled:
        return x
    unit = 256.0 / air.constellation_scale(m)
    return (np.rint(x.real * unit) + 1j * np.rint(x.imag * unit)) / unit


def tap_limit(x, m, enabled):
    """Equalized tones saturated to the 16-bit I and Q of the Q8 grid."""
    if not enabled:
        return x
    unit = 256.0 / air.constellation_scale(m)
    return (np.clip(x.real, TAP_MIN / unit, TAP_MAX / unit)
            + 1j * np.clip(x.imag, TAP_MIN / unit, TAP_MAX / unit))


def training_pass(windows, num, prior, starts, n_ss, smoothing):
    """H (rx, n_ss, tones) from Hadamard-coded training symbols at the given offsets.

    Each symbol is turned back by the phase predicted for its own window, then the
    symbols are despread with the first len(starts) columns of A and smoothed.
    """
    occ = num.occupied
    ltf = air.ltf_at(num.bw_mhz, occ)
    scale = 1.0 / len(starts)
    h = np.zeros((4, n_ss, len(occ)), complex)
    for symbol, start in enumerate(starts):
        y = windows.tones(start, occ)
        y *= np.exp(-1j * predicted_phase(prior, start, occ, num.n_fft))[None, :]
        for stream in range(n_ss):
            h[:, stream, :] += scale * air.HADAMARD[stream, symbol] * y * ltf[None, :]
    return smooth(h, num, smoothing)


# One PPDU
def receive_ppdu(samples, num, t0, cfo, options, known=None, peak=None):
    """Process one acquired PPDU from T0; known holds header truth for genie runs."""
    n_fft = num.n_fft
    ants = active(options)
    windows = Windows(samples, num, t0, cfo, options)
    if peak is None:
        # Genie runs have no peak: the STF's first N samples stand in for the block
        begin = t0 - n_fft - n_fft // 4
    else:
        # The last block of N samples on the ingress's N/8 grid that ends by the last
        # sample of the second peak's correlation (interface page, report record)
        begin = (peak + n_fft + FT_TAPS) // (n_fft // 8) * (n_fft // 8) - n_fft
    rssi_power = np.mean(np.sum(np.abs(samples[ants, max(begin, 0):begin + n_fft]) ** 2, axis=0))
    rssi = int(np.rint(40.0 * np.log10(max(rssi_power, 1e-30))))

    # Integer CFO, delay ramp and its coherence on LTF1
    wide = np.arange(-num.k_max - 16, num.k_max + 17)
    y1_wide = windows.tones(0, wide)
    shift, corr, energy = integer_cfo(y1_wide, num)
    if shift:
        windows.cfo = cfo + shift / n_fft
    ramp = -np.angle(corr)
    coherence = abs(corr) / max(energy, 1e-30)
    smoothing = options["smooth"]
    if smoothing == "auto":
        smoothing = 1.0 - coherence <= options["smooth_thresh"] / 2.0 ** 16
    occ = num.occupied
    ltf = air.ltf_at(num.bw_mhz, occ)
    unramp = np.exp(-1j * ramp * occ)[None, :]

    # Residual CFO and slope between the LTF copies
    y1 = windows.tones(0, occ)[ants]
    y2 = windows.tones(n_fft, occ)[ants]
    common, slope = ltf_phase_slope(y1, y2, num)
    prior = {"omega": common / n_fft, "eps": slope / n_fft, "ramp": ramp}

    # Header pass: plain average of the copies, which lands on their midpoint
    h_ltf = np.zeros((4, len(occ)), complex)
    h_ltf[ants] = smooth(0.5 * (y1 + y2) * ltf[None, :] * unramp, num, smoothing)

    # Noise pass: LTF2 turned back by the measured phase and slope
    turned = y2 * np.exp(-1j * (common + slope * occ))[None, :]
    sigma2 = np.sum(np.abs(y1 - turned) ** 2) / (2.0 * len(ants) * len(occ))

    # HDR symbol
    data_tones = num.data
    pilot_tones = num.pilots
    data_index = np.searchsorted(occ, data_tones)
    pilot_index = np.searchsorted(occ, pilot_tones)
    y_hdr = windows.tones(num.hdr_start(), occ)
    h0 = h_ltf
    gain = np.sum(np.abs(h0) ** 2, axis=0)
    x_hdr = tap_limit(np.sum(np.conj(h0) * y_hdr, axis=0) / gain, 1, options["tap_limit"])
    x_hdr *= np.exp(-1j * predicted_phase(prior, num.hdr_start(), occ, n_fft))
    hdr_sinr = gain / max(sigma2, 1e-30)
    correction = track(x_hdr[None, pilot_index], pilot_tones,
                       air.pilot_values(num.bw_mhz, 0, 0)[None, :], occ,
                       hdr_sinr[None, pilot_index])
    x_hdr = x_hdr * np.exp(-1j * correction)
    x_hdr = tap_limit(q8(x_hdr, 1, options["q8"]), 1, options["tap_limit"])
    hdr_soft, _ = soft_bits(x_hdr[None, data_index], hdr_sinr[None, data_index], 1, options["llr_shift"])
    hdr_soft = hdr_soft[0]
    hdr_bits = air.header_decode(saturate(hdr_soft), len(data_tones))
    fields = air.header_fields(hdr_bits)
    if known is not None:
        fields = dict(known, crc_ok=fields["crc_ok"])

    result = RxPpdu(t0=t0, cfo=windows.cfo, icfo=shift, rssi_qdb=rssi, reason=REASON_OK,
                    hdr_bits=hdr_bits, fields=fields, sigma2=sigma2,
                    hdr_x=x_hdr[data_index], hdr_soft=hdr_soft,
                    hdr_sinr=hdr_sinr[data_index])
    result.info.update(common=common, slope=slope, ramp=ramp, coherence=coherence,
                       smooth=smoothing, h_hdr=h_ltf)
    if known is None:
        if not fields["crc_ok"]:
            result.reason = REASON_CRC
            return result
        if (fields["n_ss"] > len(ants) or fields["modulation"] == 7 or fields["cp"] == 3 or
                not 1 <= fields["n_sym"] <= 512 or
                not num.payload_fits(fields["n_sym"], fields["cp"],
                                     air.MID_PERIODS[fields["mid"]], fields["n_ss"])):
            result.reason = REASON_RANGE
            return result
    n_ss, m, cp, n_sym = fields["n_ss"], air.MOD_BITS[fields["modulation"]], fields["cp"], fields["n_sym"]
    period = air.MID_PERIODS[fields.get("mid", 0)]
    n_mid = air.N_MID[n_ss]

    # MIMO pass on MLTF1 to MLTF4
    starts = [num.mltf_start(symbol) for symbol in range(4)]
    h = training_pass(windows, num, prior, starts, n_ss, smoothing)
    g, bias, sinr = mmse(np.transpose(h, (2, 0, 1)), sigma2, options["weight_bits"])
    result.sinr = sinr[data_index].T
    result.snr_qdb = [qdb(np.mean(result.sinr[i])) if i < n_ss else 0 for i in range(4)]

    # Signal loss over the ingress's running windows
    end = t0 + num.ppdu_end(n_sym, cp, period, n_ss)
    loss = loss_window(samples, num, ants, t0 if peak is None else peak, options["loss_shift"],
                       training_samples(num, t0, n_sym, cp, period, n_ss), end)
    if loss is not None:
        result.reason = REASON_SIG_LOSS
        result.info["loss_at"] = loss - n_fft + 1
        return result

    # Data symbols with pilot tracking, new weights after each midamble
    cfg = track_settings(options, t0, num)
    updater = None if cfg is None else ChannelUpdater(
        cfg, np.transpose(h, (2, 0, 1)), sigma2, num, m, n_sym, period,
        lambda matrix, noise: mmse(matrix, noise, options["weight_bits"]))
    x_all = np.zeros((n_sym, n_ss, len(data_tones)), complex)
    sinr_sym = np.zeros((n_sym, n_ss, len(data_tones)))
    result.info["midambles"] = 0
    for symbol in range(n_sym):
        if period and symbol and symbol % period == 0 and options["midambles"]:
            starts = [num.mid_start(symbol // period, mid, cp, period, n_ss) for mid in range(n_mid)]
            h = training_pass(windows, num, prior, starts, n_ss, smoothing)
            g, bias, sinr = mmse(np.transpose(h, (2, 0, 1)), sigma2, options["weight_bits"])
            result.info["midambles"] += 1
            if updater is not None:
                updater.restart(np.transpose(h, (2, 0, 1)))
        sinr_sym[symbol] = sinr[data_index].T
        start = num.data_start(symbol, cp, period, n_ss)
        y = windows.tones(start, occ)
        # The detector saturates its tones, and the tracker saturates them again
        # after its rotation, so a tone far out is clipped twice
        x = tap_limit(np.einsum("tsr,rt->st", g, y) / bias.T, m, options["tap_limit"])
        x *= np.exp(-1j * predicted_phase(prior, start, occ, n_fft))[None, :]
        expected = np.array([air.pilot_values(num.bw_mhz, symbol + 1, stream) for stream in range(n_ss)])
        correction = track(x[:, pilot_index], pilot_tones, expected, occ,
                           sinr[pilot_index].T)
        x = x * np.exp(-1j * correction)[None, :]
        x_all[symbol] = tap_limit(q8(x[:, data_index], m, options["q8"]), m, options["tap_limit"])
        if updater is not None:
            theta = predicted_phase(prior, start, occ, n_fft) + correction
            g, bias, sinr = updater.step(symbol, y, x, theta, (g, bias, sinr))
    soft, margin = soft_bits(x_all, sinr_sym, m, options["llr_shift"])
    result.x = x_all
    result.sinr_sym = sinr_sym
    result.soft = soft
    result.margin = margin
    result.llr = saturate(soft)
    result.info["last"] = end - 1
    if updater is not None:
        result.info["track_skipped"] = updater.skipped
        result.info["track_updated"] = updater.updated
        result.info["track_near"] = updater.near
    return result


def training_samples(num, t0, n_sym, cp, period, n_ss):
    """Sample indices from T0 on that lie in an MLTF or MID symbol, CP included."""
    n_fft = num.n_fft
    inside = np.zeros(t0 + num.ppdu_end(n_sym, cp, period, n_ss), dtype=bool)
    inside[t0 + num.mltf_start(0) - n_fft // 4:t0 + num.mltf_start(3) + n_fft] = True
    for j in range(1, air.midamble_count(n_sym, period) + 1):
        for m in range(air.N_MID[n_ss]):
            start = t0 + num.mid_start(j, m, cp, period, n_ss)
            inside[start - n_fft // 4:start + n_fft] = True
    return inside


def loss_window(samples, num, ants, peak, loss_shift, training, end):
    """Last sample of the first judged window below RSSI >> LOSS_SHIFT, or None.

    The windows hold N samples and end on the grid of N/8 sub-blocks counted
    from the first sample of the stream. The RSSI is the last window that
    ends by the last sample of the second LTF peak's correlation, and the
    watch starts at the fine-timing verdict, W labels later. A window with
    more than N/4 training samples, or one that ends after the PPDU's last
    sample, is not judged.
    """
    n_fft = num.n_fft
    step = n_fft // 8
    power = np.sum(np.abs(samples[ants, :end]) ** 2, axis=0)
    power = np.rint(power).astype(np.int64)
    total = np.concatenate([[0], np.cumsum(power)])

    def window(last):
        return int(total[last + 1] - total[last + 1 - n_fft]) // n_fft

    confirm = peak + n_fft + FT_TAPS - 1
    rssi = window((confirm + 1) // step * step - 1)
    limit = rssi >> loss_shift
    verdict = (confirm + n_fft // 16 + FT_ENERGY_WINDOW[num.bw_mhz] + n_fft // 128 - 2
               + ref2_offset(num))
    first = (verdict // step + 1) * step - 1
    counted = np.concatenate([[0], np.cumsum(training)])
    for last in range(first, min(end, samples.shape[1]), step):
        if counted[last + 1] - counted[last + 1 - n_fft] > n_fft // 4:
            continue
        if window(last) < limit:
            return last
    return None


def receive(samples, bw_mhz, options=None, genie=None):
    """Receive every PPDU in a sample stream (4, n).

    genie is a list of truths (t0, cfo and header fields) that replaces the search.
    """
    options = dict(DEFAULT_OPTIONS, **(options or {}))
    num = air.NUMEROLOGY[bw_mhz]
    samples = np.asarray(samples, complex)
    results = []
    if genie is not None:
        for truth in genie:
            results.append(receive_ppdu(samples, num, truth["t0"], truth["cfo"], options,
                                        known=truth.get("fields")))
        return results

    position = 0
    false_alarms = 0
    while True:
        found = detect(samples, num, options, position)
        if found is None:
            break
        detected, coarse, run_end, power = found
        timing = fine_timing(samples, num, options, detected, coarse, run_end, power)
        if timing is None:
            false_alarms += 1
            position = run_end if run_end is not None else detected + num.n_fft // 16
            continue
        t0, cfo, peak = timing
        if t0 + num.ppdu_end(1, 0) > samples.shape[1]:
            break
        result = receive_ppdu(samples, num, t0, cfo, options, peak=peak)
        result.info["false_alarms_before"] = false_alarms
        results.append(result)
        if result.reason in (REASON_OK,):
            position = result.info["last"] + 1
        elif "loss_at" in result.info:
            position = result.info["loss_at"] + num.n_fft
        else:
            position = t0 + num.hdr_start() + num.n_fft
    return results


def receive_ideal(samples, bw_mhz, t0, acquired, options=None):
    """One PPDU again with T0 on the true first path, the acquired CFO and its header fields."""
    options = dict(DEFAULT_OPTIONS, **(options or {}))
    return receive_ppdu(np.asarray(samples, complex), air.NUMEROLOGY[bw_mhz], t0, acquired.cfo,
                        options, known=acquired.fields)

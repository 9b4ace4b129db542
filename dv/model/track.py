"""Decision-directed channel update of the specification, in double precision."""
import math
from statistics import NormalDist

import numpy as np

from . import air

# Gate: a data tone is skipped when an active stream's SINR lies below the
# threshold of the PPDU's modulation, in dB, by bits per tone. Pilot tones are
# never gated. The thresholds put a hard decision's error rate per axis at
# GATE_ERROR (gate_table derives them).
GATE_ERROR = 0.4
GATE_DB = {1: -15.0, 2: -12.0, 4: -5.0, 6: 1.0, 8: 7.0, 10: 13.0, 12: 19.0}
GATE_PILOTS = False

# The design's forms of the gate thresholds, mini-float (man, exp) of value
# man 2^(exp - 11), and of the unit-power factor, (man, exp) of man 2^-exp
GATE_MFLOAT = {1: (2072, -5), 2: (2068, -4), 4: (2591, -2), 6: (2578, 0), 8: (2566, 2),
               10: (2554, 4), 12: (2542, 6)}
UNIT_FACTOR = {1: (32768, 15), 2: (46341, 16), 4: (41449, 17), 6: (40450, 18),
               8: (40211, 19), 10: (40152, 20), 12: (40137, 21)}

DEFAULT_MU = 4

# TRACK.MU takes no value below 2, where the step would overshoot on its own
# tone: a write of 0 or 1 stores 2 (interface page)
MU_MIN = 2

# The design decides the gate on its own fixed-point SINR, so a tone whose
# deciding SINR lies this close to the threshold in the model may fall on
# the other side in the design. The testbench bounds the difference in
# skipped tones by the count of such tones.
GATE_NEAR_DB = 0.5


def gate_db(m, error=GATE_ERROR):
    """Threshold in whole dB at which a hard decision errs on an axis at the given rate."""
    z = NormalDist().inv_cdf(1.0 - error)
    sinr = z * z / 2.0 if m == 1 else z * z * (2 ** m - 1) / 3.0
    return round(10.0 * math.log10(sinr))


def nearest_mfloat(value):
    """(man, exp) of man 2^(exp - 11) nearest to a positive value."""
    exp = math.floor(math.log2(value))
    man = round(value * 2.0 ** (11 - exp))
    return (2048, exp + 1) if man == 4096 else (man, exp)


def gate_table(error=GATE_ERROR):
    """Mini-float thresholds by bits per tone for a hard-decision error rate per axis."""
    return {m: nearest_mfloat(10.0 ** (gate_db(m, error) / 10.0)) for m in GATE_MFLOAT}


def settings(options, t0, num):
    """Update settings of the PPDU at T0, or None when the update is off.

    options["track"] is None, one dict of enable and mu for every PPDU, or a
    list of (true T0, dict) of which the entry within N/8 of t0 applies. For
    studies of the gate, which no design setting changes, a dict may also set
    gate to False (no tone skipped), gate_shift to a number of octaves by
    which the step of a gated tone is made smaller instead of skipping it,
    gate_error to another error rate per axis for the thresholds, or
    gate_form to "stream" (only the columns of the streams below the
    threshold keep their H) or "mean" (the mean SINR of the active streams
    is compared).
    """
    chosen = options.get("track")
    if isinstance(chosen, (list, tuple)):
        near = [cfg for start, cfg in chosen if abs(start - t0) <= num.n_fft // 8]
        chosen = near[0] if near else None
    if not chosen or not chosen.get("enable"):
        return None
    return {"enable": True, "mu": stored_mu(chosen.get("mu", DEFAULT_MU)),
            "gate": bool(chosen.get("gate", True)), "gate_shift": chosen.get("gate_shift"),
            "gate_error": chosen.get("gate_error"), "gate_form": chosen.get("gate_form", "any")}


def stored_mu(mu):
    """MU as TRACK holds it after a write of mu."""
    return max(MU_MIN, int(mu))


def decide(x, m):
    """Nearest unit-power constellation point of each value; BPSK on the real axis."""
    scale = air.constellation_scale(m)
    if m == 1:
        return np.where(x.real >= 0.0, 1.0, -1.0) + 0j
    top = 2 ** (m // 2) - 1

    def axis(values):
        level = 2.0 * np.floor(values / scale / 2.0) + 1.0
        return np.clip(level, -top, top)

    return (axis(x.real) + 1j * axis(x.imag)) * scale


def skipped_symbol(symbol, n_sym, period):
    """No update from the last data symbol, nor from the last one before a midamble."""
    if symbol == n_sym - 1:
        return True
    return bool(period) and (symbol + 1) % period == 0


def gate(sinr, m, pilot=None, table=None, form="any"):
    """True where a tone is skipped: sinr (tones, active streams), linear.
    The study form "stream" gives (tones, streams), the streams skipped."""
    man, exp = (table or GATE_MFLOAT)[m]
    threshold = man * 2.0 ** (exp - 11)
    if form == "stream":
        low = sinr < threshold
    elif form == "mean":
        low = np.mean(sinr, axis=-1) < threshold
    else:
        low = np.any(sinr < threshold, axis=-1)
    if pilot is not None and not GATE_PILOTS:
        low = low & ~(pilot[:, None] if low.ndim == 2 else pilot)
    return low


def near_gate(sinr, m, pilot=None, table=None):
    """True where the lowest SINR of a tone lies within GATE_NEAR_DB of the threshold."""
    man, exp = (table or GATE_MFLOAT)[m]
    lowest = np.maximum(np.min(sinr, axis=-1), 1e-30)
    near = np.abs(10.0 * np.log10(lowest / (man * 2.0 ** (exp - 11)))) < GATE_NEAR_DB
    if pilot is not None and not GATE_PILOTS:
        near = near & ~pilot
    return near


def update(h, y, x, theta, mu, skip=None):
    """H + 2^-mu e x^H with e = y' - H x and y' = y exp(-j theta).

    h (tones, rx, streams), y (rx, tones) received bins, x (streams, tones)
    decisions or pilot values at unit power, theta (tones,) the phase taken
    out of the tone's equalized symbols. Skipped tones keep their H, or
    skipped columns where skip is (tones, streams).
    """
    turned = y.T * np.exp(-1j * np.asarray(theta))[:, None]
    error = turned - np.einsum("trs,st->tr", h, x)
    step = 2.0 ** -mu * error[:, :, None] * np.conj(x.T)[:, None, :]
    if skip is not None:
        step = step * (~skip[:, None, None] if skip.ndim == 1 else ~skip[:, None, :])
    return h + step


class ChannelUpdater:
    """H of one PPDU over its occupied tones, updated after each data symbol.

    The new H of symbol s is refreshed through the MMSE weights and used by
    symbol s + 1 on every tone.
    """

    def __init__(self, cfg, h, sigma2, num, m, n_sym, period, mmse):
        self.mu = cfg["mu"]
        self.gate = cfg.get("gate", True)
        self.gate_shift = cfg.get("gate_shift")
        error = cfg.get("gate_error")
        self.table = None if error is None else gate_table(error)
        self.form = cfg.get("gate_form", "any")
        self.h = np.array(h, complex)
        self.sigma2 = sigma2
        self.num = num
        self.m = m
        self.n_sym = n_sym
        self.period = period
        self.mmse = mmse
        self.pilot = np.isin(num.occupied, num.pilots)
        self.pilot_index = np.flatnonzero(self.pilot)
        self.skipped = 0
        self.updated = 0
        self.near = 0

    def restart(self, h):
        """A midamble pass replaces H."""
        self.h = np.array(h, complex)

    def decisions(self, symbol, x):
        n_ss = x.shape[0]
        decided = decide(x, self.m)
        pilots = np.array([air.pilot_values(self.num.bw_mhz, symbol + 1, stream)
                           for stream in range(n_ss)])
        decided[:, self.pilot_index] = pilots
        return decided

    def step(self, symbol, y, x, theta, weights):
        """Update from data symbol s (x: its corrected tones over the occupied
        tones); returns the weights of symbol s + 1."""
        if skipped_symbol(symbol, self.n_sym, self.period):
            return weights
        sinr = weights[2]
        if self.gate:
            skip = gate(sinr, self.m, self.pilot, self.table, self.form)
        else:
            skip = np.zeros(len(self.pilot), bool)
        touched = skip if skip.ndim == 1 else np.any(skip, axis=-1)
        self.skipped += int(touched.sum())
        self.near += int(near_gate(sinr, self.m, self.pilot, self.table).sum())
        self.updated += int((~touched).sum())
        decided = self.decisions(symbol, x)
        if self.gate_shift is None:
            self.h = update(self.h, y, decided, theta, self.mu, skip)
        else:
            full = update(self.h, y, decided, theta, self.mu)
            small = update(self.h, y, decided, theta, self.mu + self.gate_shift)
            self.h = np.where(skip[:, None, None], small, full)
        return self.mmse(self.h, self.sigma2)


# Integer steps of one tone, for the updater's unit test
def axis_levels(values, m):
    """Decision levels 2u - (2^a - 1) of Q8-grid values; BPSK has level 0 on Q."""
    a = 1 if m == 1 else m // 2
    values = np.asarray(values, dtype=np.int64)
    u = np.clip(np.floor_divide(values + 256 * 2 ** a, 512), 0, 2 ** a - 1)
    return 2 * u - (2 ** a - 1)


def tone_levels(x, m, n_ss, pilot_value=None):
    """Complex integer levels of the four streams: decisions, or the pilot
    value on I of every active stream."""
    levels = np.zeros(4, dtype=complex)
    for stream in range(n_ss):
        if pilot_value is not None:
            levels[stream] = pilot_value[stream]
        elif m == 1:
            levels[stream] = axis_levels(x[stream].real, 1)
        else:
            levels[stream] = complex(axis_levels(x[stream].real, m), axis_levels(x[stream].imag, m))
    return levels


def mfloat_value(man, exp):
    return man * 2.0 ** (exp - 11)


def gated(sinr, m, n_ss):
    """True when an active stream's SINR (man, exp) lies below the threshold."""
    threshold = mfloat_value(*GATE_MFLOAT[m])
    return any(sinr[s][0] == 0 or mfloat_value(*sinr[s]) < threshold for s in range(n_ss))


def round_half_up(value):
    return complex(np.floor(value.real + 0.5), np.floor(value.imag + 0.5))


def saturate16(value):
    return complex(min(max(value.real, -32768), 32767), min(max(value.imag, -32768), 32767))


def refresh_tone(h, y, levels, phase, mu, m):
    """H' of one tone by the specification's steps 3 to 5, the derotation in
    double precision: h (rx, stream) complex integers, y (rx,) bins, levels
    (stream,) complex integer levels, phase the 16-bit angle, m the bits of
    the unit-power factor's row (1 on pilot tones).

    Returns H', per entry the bound in LSB per axis against the design, whose
    rotation lies within 1.5 + |y| 2^-15 LSB per axis of the exact one, and
    the number of axes that saturated.
    """
    man, exp = UNIT_FACTOR[m]
    c = man * 2.0 ** -exp
    turned = np.array([saturate16(v * np.exp(2j * np.pi * phase / 2 ** 16)) for v in y])
    out = np.array(h, dtype=complex)
    bound = np.zeros(h.shape, dtype=np.int64)
    saturated = 0
    for r in range(h.shape[0]):
        exact = complex(sum(int(h[r, s].real) * int(levels[s].real) - int(h[r, s].imag) * int(levels[s].imag)
                            for s in range(h.shape[1])),
                        sum(int(h[r, s].real) * int(levels[s].imag) + int(h[r, s].imag) * int(levels[s].real)
                            for s in range(h.shape[1])))
        hx = complex((man * int(exact.real) + 2 ** (exp - 1)) >> exp,
                     (man * int(exact.imag) + 2 ** (exp - 1)) >> exp)
        error = turned[r] - hx
        rotation = 1.5 + abs(y[r]) * 2.0 ** -15
        for s in range(h.shape[1]):
            step = round_half_up(2.0 ** -mu * c * error * np.conj(levels[s]))
            out[r, s] = saturate16(h[r, s] + step)
            saturated += int(out[r, s].real != (h[r, s] + step).real)
            saturated += int(out[r, s].imag != (h[r, s] + step).imag)
            spread = 2.0 ** -mu * c * (abs(levels[s].real) + abs(levels[s].imag)) * rotation
            bound[r, s] = int(np.ceil(spread)) + 1 if levels[s] != 0 else 0
    return out, bound, saturated

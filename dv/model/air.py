"""Air interface: numerology, sequences, mapping and header coding."""
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

CLOCK_HZ = 360e6
TONE_HZ = 156.25e3
HDR_BITS = 48
HDR_INFO_BITS = 32
CRC_POLY = 0x1021
HEX_DIGITS = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)

BW_CODES = {80: 0, 160: 1, 320: 2}
MOD_BITS = {0: 1, 1: 2, 2: 4, 3: 6, 4: 8, 5: 10, 6: 12}
MOD_NAMES = {"bpsk": 0, "qpsk": 1, "qam16": 2, "qam64": 3, "qam256": 4, "qam1024": 5, "qam4096": 6}
CP_FRACTION = {0: 16, 1: 8, 2: 4}
MID_PERIODS = {0: 0, 1: 16, 2: 32, 3: 64}
MID_CODES = {period: code for code, period in MID_PERIODS.items()}
N_MID = {1: 1, 2: 2, 3: 4, 4: 4}

# Hadamard cover of the MLTF symbols, A[stream][symbol]
HADAMARD = np.array([[1, 1, 1, 1],
                     [1, -1, 1, -1],
                     [1, 1, -1, -1],
                     [1, -1, -1, 1]], dtype=float)


def lfsr_bits(width, tap_high, tap_low, count):
    state = (1 << width) - 1
    mask = state
    out = np.empty(count, dtype=np.uint8)
    for n in range(count):
        bit = ((state >> tap_high) ^ (state >> tap_low)) & 1
        out[n] = bit
        state = ((state << 1) | bit) & mask
    return out


@lru_cache(maxsize=None)
def s9_period():
    return lfsr_bits(9, 8, 4, 511)


@lru_cache(maxsize=None)
def s7_period():
    return lfsr_bits(7, 6, 3, 127)


def s9(index):
    return s9_period()[np.asarray(index) % 511]


def s7(index):
    return s7_period()[np.asarray(index) % 127]


@dataclass(frozen=True)
class Numerology:
    bw_mhz: int
    n_fft: int
    k_max: int
    n_pilot: int

    @property
    def bw_code(self):
        return BW_CODES[self.bw_mhz]

    @property
    def sample_rate(self):
        return self.bw_mhz * 1e6

    @property
    def valid_per_9(self):
        return {80: 2, 160: 4, 320: 8}[self.bw_mhz]

    def cp_len(self, cp_code):
        return self.n_fft // CP_FRACTION[cp_code]

    @property
    def backoff(self):
        return self.n_fft // 64

    @property
    def occupied(self):
        tones = np.arange(-self.k_max, self.k_max + 1)
        return tones[np.abs(tones) >= 2]

    @property
    def pilots(self):
        half = 17 + 30 * np.arange(self.n_pilot // 2)
        return np.concatenate([-half[::-1], half])

    @property
    def data(self):
        occupied = self.occupied
        return occupied[~np.isin(occupied, self.pilots)]

    @property
    def stf_tones(self):
        tones = 16 * np.arange(-(self.k_max // 16), self.k_max // 16 + 1)
        return tones[np.abs(tones) >= 2]

    def bins(self, tones):
        return np.asarray(tones) % self.n_fft

    @property
    def n_occ(self):
        return 2 * (self.k_max - 1)

    # Field positions in samples from T0 (useful part)
    def hdr_start(self):
        return 2 * self.n_fft + self.n_fft // 4

    def mltf_start(self, m):
        return 2 * self.n_fft + (m + 1) * 5 * self.n_fft // 4 + self.n_fft // 4

    def data_start(self, d, cp_code, period=0, n_ss=1):
        c = self.cp_len(cp_code)
        before = midambles_before(d, period) * N_MID[n_ss] * 5 * self.n_fft // 4
        return 2 * self.n_fft + 25 * self.n_fft // 4 + d * (self.n_fft + c) + before + c

    def mid_start(self, j, m, cp_code, period, n_ss):
        """Useful part of MID symbol m of midamble j (from 1), after data symbol j M - 1."""
        symbol = self.n_fft + self.cp_len(cp_code)
        return (2 * self.n_fft + 25 * self.n_fft // 4 + j * period * symbol +
                ((j - 1) * N_MID[n_ss] + m) * 5 * self.n_fft // 4 + self.n_fft // 4)

    def payload(self, n_sym, cp_code, period=0, n_ss=1):
        """Data and midamble samples of a PPDU."""
        return (n_sym * (self.n_fft + self.cp_len(cp_code)) +
                midamble_count(n_sym, period) * N_MID[n_ss] * 5 * self.n_fft // 4)

    def payload_fits(self, n_sym, cp_code, period=0, n_ss=1):
        """The header's length rule: at most 512 data symbols' worth of samples at the CP."""
        return self.payload(n_sym, cp_code, period, n_ss) <= 512 * (self.n_fft + self.cp_len(cp_code))

    def ppdu_end(self, n_sym, cp_code, period=0, n_ss=1):
        return 2 * self.n_fft + 25 * self.n_fft // 4 + self.payload(n_sym, cp_code, period, n_ss)


def midambles_before(d, period):
    return d // period if period else 0


def midamble_count(n_sym, period):
    return max(0, (n_sym - 1) // period) if period else 0


NUMEROLOGY = {
    80: Numerology(80, 512, 241, 16),
    160: Numerology(160, 1024, 481, 32),
    320: Numerology(320, 2048, 961, 64),
}


@lru_cache(maxsize=None)
def ltf_values(bw_mhz):
    num = NUMEROLOGY[bw_mhz]
    return 1.0 - 2.0 * s9(np.arange(num.n_occ))


def ltf_at(bw_mhz, tones):
    """L[k] for occupied tones k."""
    num = NUMEROLOGY[bw_mhz]
    tones = np.asarray(tones)
    index = np.where(tones < 0, tones + num.k_max, tones + num.k_max - 3)
    return ltf_values(bw_mhz)[index]


@lru_cache(maxsize=None)
def stf_values(bw_mhz):
    count = len(NUMEROLOGY[bw_mhz].stf_tones)
    n = np.arange(count)
    return ((1.0 - 2.0 * s9(2 * n)) + 1j * (1.0 - 2.0 * s9(2 * n + 1))) / np.sqrt(2.0)


def pilot_values(bw_mhz, symbol, stream):
    """Pilot values in ascending tone order for symbol u of a stream."""
    num = NUMEROLOGY[bw_mhz]
    sign = 1.0 - 2.0 * float(s7((symbol + stream) % 127))
    return ltf_at(bw_mhz, num.pilots) * sign


# Gray-coded PAM per axis
def axis_bits(m):
    return 1 if m == 1 else m // 2


def constellation_scale(m):
    return 1.0 if m == 1 else 1.0 / np.sqrt(2.0 * (2 ** m - 1) / 3.0)


def bits_to_levels(bits, a):
    """Gray-decode groups of a bits (first most significant) to PAM levels 2u - (2^a - 1)."""
    bits = bits.reshape(-1, a).astype(np.int64)
    u = np.zeros(bits.shape[0], dtype=np.int64)
    running = np.zeros(bits.shape[0], dtype=np.int64)
    for t in range(a):
        running = running ^ bits[:, t]
        u = (u << 1) | running
    return 2 * u - (2 ** a - 1)


def level_bits(a):
    """Axis bits of every level, rows in ascending level order."""
    levels = np.arange(2 ** a)
    gray = levels ^ (levels >> 1)
    return ((gray[:, None] >> (a - 1 - np.arange(a))[None, :]) & 1).astype(np.uint8)


def map_bits(bits, m):
    """Map m bits per tone to points on the level grid (unscaled)."""
    bits = np.asarray(bits, dtype=np.uint8).reshape(-1, m)
    if m == 1:
        return (2.0 * bits[:, 0] - 1.0).astype(complex)
    a = m // 2
    real = bits_to_levels(bits[:, :a].reshape(-1), a)
    imag = bits_to_levels(bits[:, a:].reshape(-1), a)
    return real + 1j * imag.astype(float)


def header_crc(info_bits):
    register = 0xFFFF
    for bit in info_bits[:HDR_INFO_BITS]:
        feedback = int(bit) ^ (register >> 15)
        register = (register << 1) & 0xFFFF
        if feedback:
            register ^= CRC_POLY
    return np.array([(register >> (15 - i)) & 1 for i in range(16)], dtype=np.uint8)


def header_bits(n_ss, modulation, cp, n_sym, ldpc, mid=0):
    """Header bits; mid is the midamble period's code (0 none, 1 to 3 for 16, 32, 64)."""
    info = 0
    info |= (n_ss - 1) & 0x3
    info |= (modulation & 0x7) << 2
    info |= (cp & 0x3) << 5
    info |= (n_sym & 0x3FF) << 7
    info |= (mid & 0x3) << 17
    info |= (ldpc & 0x1FFF) << 19
    bits = np.array([(info >> i) & 1 for i in range(HDR_INFO_BITS)], dtype=np.uint8)
    return np.concatenate([bits, header_crc(bits)])


def header_fields(bits):
    info = bits_to_int(bits[:HDR_INFO_BITS])
    return {
        "n_ss": (info & 0x3) + 1,
        "modulation": (info >> 2) & 0x7,
        "cp": (info >> 5) & 0x3,
        "n_sym": (info >> 7) & 0x3FF,
        "mid": (info >> 17) & 0x3,
        "ldpc": (info >> 19) & 0x1FFF,
        "crc_ok": bool(np.array_equal(header_crc(bits), bits[HDR_INFO_BITS:])),
    }


def header_whitening(n_tones):
    return s7(np.arange(n_tones))


def header_encode(bits, n_tones):
    t = np.arange(n_tones)
    return bits[t % HDR_BITS] ^ header_whitening(n_tones)


def header_decode(soft, n_tones):
    """Combine the soft bits of each header bit's repeats, then take the sign."""
    soft = np.asarray(soft, dtype=float)
    unwhitened = np.where(header_whitening(n_tones) == 1, -soft, soft)
    sums = np.bincount(np.arange(n_tones) % HDR_BITS, weights=unwhitened, minlength=HDR_BITS)
    return (sums < 0).astype(np.uint8)


def bits_to_int(bits):
    value = 0
    for n, bit in enumerate(bits):
        value |= int(bit) << n
    return value


def bits_to_hex(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    digits = (len(bits) + 3) // 4
    padded = np.zeros(digits * 4, dtype=np.uint8)
    padded[:len(bits)] = bits
    nibbles = padded.reshape(-1, 4) @ np.array([1, 2, 4, 8])
    return HEX_DIGITS[nibbles[::-1]].tobytes().decode()

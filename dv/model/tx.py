"""PPDU transmitter after the air interface page."""
from dataclasses import dataclass, field

import numpy as np

from . import air

N_CHAINS = 4


@dataclass
class Ppdu:
    bw_mhz: int
    n_ss: int
    modulation: int
    cp: int
    n_sym: int
    ldpc: int
    hdr_bits: np.ndarray
    hdr_coded: np.ndarray
    bits: np.ndarray            # (n_sym, n_ss, n_data * m)
    points: np.ndarray          # (n_sym, n_ss, n_data), unit-power constellation
    waveform: np.ndarray        # (4, samples), unit mean power per active chain
    t0: int                     # first sample of LTF copy 1 in the waveform
    info: dict = field(default_factory=dict)
    mid: int = 0                # midamble period in data symbols, 0 for none

    @property
    def num(self):
        return air.NUMEROLOGY[self.bw_mhz]

    @property
    def bits_per_tone(self):
        return air.MOD_BITS[self.modulation]

    @property
    def length(self):
        return self.waveform.shape[1]

    @property
    def end(self):
        """Samples from T0 to the end of the PPDU."""
        return self.num.ppdu_end(self.n_sym, self.cp, self.mid, self.n_ss)


def ofdm(freq, num, cp_len):
    """Turn (..., N) bins into time symbols with a cyclic prefix in front."""
    time = np.fft.ifft(freq, axis=-1) * num.n_fft
    if cp_len:
        time = np.concatenate([time[..., -cp_len:], time], axis=-1)
    return time


def build(bw_mhz=80, n_ss=1, modulation=0, cp=2, n_sym=4, ldpc=0, seed=0,
          hdr_bits=None, mid=0):
    """Build one PPDU; hdr_bits overrides the header (for bad-header cases).

    mid is the midamble period in data symbols (0, 16, 32 or 64).
    """
    rng = np.random.default_rng(seed)
    num = air.NUMEROLOGY[bw_mhz]
    n_fft = num.n_fft
    m = air.MOD_BITS[modulation]
    scale = air.constellation_scale(m)
    occ_bins = num.bins(num.occupied)
    pilot_bins = num.bins(num.pilots)
    data_bins = num.bins(num.data)
    n_data = len(data_bins)
    ltf = air.ltf_values(bw_mhz)
    occ_gain = 1.0 / np.sqrt(num.n_occ)

    # STF and LTF from chain 0
    stf = np.zeros((N_CHAINS, n_fft), complex)
    stf[0, num.bins(num.stf_tones)] = air.stf_values(bw_mhz) / np.sqrt(len(num.stf_tones))
    stf_time = ofdm(stf, num, 0)

    ltf_freq = np.zeros((N_CHAINS, n_fft), complex)
    ltf_freq[0, occ_bins] = ltf * occ_gain
    ltf_symbol = ofdm(ltf_freq, num, 0)
    ltf_time = np.concatenate([ltf_symbol[:, -n_fft // 4:], ltf_symbol, ltf_symbol], axis=1)

    # Header symbol
    if hdr_bits is None:
        hdr_bits = air.header_bits(n_ss, modulation, cp, n_sym, ldpc, air.MID_CODES[mid])
    hdr_bits = np.asarray(hdr_bits, dtype=np.uint8)
    hdr_coded = air.header_encode(hdr_bits, n_data)
    hdr = np.zeros((N_CHAINS, n_fft), complex)
    hdr[0, data_bins] = air.map_bits(hdr_coded, 1) * occ_gain
    hdr[0, pilot_bins] = air.pilot_values(bw_mhz, 0, 0) * occ_gain
    hdr_time = ofdm(hdr, num, n_fft // 4)

    # MLTF, Hadamard coded
    mltf = np.zeros((4, N_CHAINS, n_fft), complex)
    for symbol in range(4):
        for stream in range(n_ss):
            mltf[symbol, stream, occ_bins] = air.HADAMARD[stream, symbol] * ltf * occ_gain
    mltf_time = ofdm(mltf, num, n_fft // 4)
    mltf_time = np.concatenate(list(mltf_time), axis=1)

    # Data
    bits = rng.integers(0, 2, size=(n_sym, n_ss, n_data * m), dtype=np.uint8)
    points = air.map_bits(bits.reshape(-1), m).reshape(n_sym, n_ss, n_data) * scale
    data = np.zeros((n_sym, N_CHAINS, n_fft), complex)
    data[:, :n_ss, :][..., data_bins] = points * occ_gain
    for symbol in range(n_sym):
        for stream in range(n_ss):
            data[symbol, stream, pilot_bins] = air.pilot_values(bw_mhz, symbol + 1, stream) * occ_gain
    data_time = ofdm(data, num, num.cp_len(cp))

    # Midambles of n_mid MLTF symbols after every mid data symbols
    n_mid = air.N_MID[n_ss]
    pieces = []
    for symbol in range(n_sym):
        pieces.append(data_time[symbol])
        if mid and (symbol + 1) % mid == 0 and symbol + 1 < n_sym:
            pieces += [mltf_time[:, m * 5 * n_fft // 4:(m + 1) * 5 * n_fft // 4] for m in range(n_mid)]
    data_time = np.concatenate(pieces, axis=1) if n_sym else np.zeros((N_CHAINS, 0))

    waveform = np.concatenate([stf_time, ltf_time, hdr_time, mltf_time, data_time], axis=1)
    t0 = n_fft + n_fft // 4
    ppdu = Ppdu(bw_mhz, n_ss, modulation, cp, n_sym, ldpc, hdr_bits, hdr_coded,
                bits, points, waveform, t0, mid=mid)
    assert waveform.shape[1] == t0 + ppdu.end
    return ppdu

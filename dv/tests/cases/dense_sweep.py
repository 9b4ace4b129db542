"""Dense channels at the delay-spread limit over every bandwidth, CP, antenna mask and SNR."""
from dv.model import air
from dv.tests.cases import robust

# Taps at every delay from 0 to the delay-spread limit (specification, operating limits)
TAPS = {80: {"1/16": 19, "1/8": 51, "1/4": 114},
        160: {"1/16": 37, "1/8": 101, "1/4": 227},
        320: {"1/16": 74, "1/8": 201, "1/4": 454}}
CP_NAMES = {"1/16": "cp16", "1/8": "cp8", "1/4": "cp4"}
MASKS = {"m1": 0x1, "m3": 0x3, "m7": 0x7, "mf": 0xF, "dead": 0xF}
SNRS_DB = (6.0, 10.0, 20.0, 30.0)
PREAMBLE_DBFS = -22.0

# PPDUs at each SNR, fewer at the wider bandwidths, whose PPDUs take longer to model
ROUNDS = {80: 16, 160: 16, 320: 12}


def dense_ppdu(bw, cp):
    """One BPSK symbol through a new channel of equal Rayleigh taps."""
    return {"n_ss": 1, "modulation": "bpsk", "cp": cp, "n_sym": 1,
            "channel": {"kind": "uniform", "taps": TAPS[bw][cp]}}


def dense(bw, cp, mask, seed, rounds, **case):
    """PPDUs at every SNR in turn, N samples of noise apart, preamble at -22 dBFS.

    The model's T0 and the report's may lie anywhere inside the channel.
    """
    n_fft = air.NUMEROLOGY[bw].n_fft
    base = {"bw": bw, "seed": seed, "preamble_dbfs": PREAMBLE_DBFS, "ant_mask": MASKS[mask],
            "snr_db": list(SNRS_DB) * rounds, "gap_us": n_fft / bw, "t0_spread": TAPS[bw][cp] - 1,
            "ppdus": [dense_ppdu(bw, cp)] * (len(SNRS_DB) * rounds)}
    if mask == "dead":
        base["dead"] = (seed % 4,)
    return dict(base, **case)


def lone_ahead(bw, count, seed, snrs, mask="mf"):
    """Each dense CP 1/4 PPDU behind a lone STF of -28 to -16 dBFS, 2N to 3N samples ahead."""
    lone = robust.lone_stfs(count, seed, bw=bw)
    return dense(bw, "1/4", mask, seed, 1, snr_db=list(snrs), lead_us=lone["lead_us"],
                 gap_us=lone["gap_us"], lone_stfs=lone["lone_stfs"],
                 ppdus=[dense_ppdu(bw, "1/4")] * count)


def noisy_lone(bw, count, seed):
    """Lone STFs at the preamble's level ahead of PPDUs at 6 dB, in the PPDUs' noise."""
    case = lone_ahead(bw, count, seed, [6.0] * count)
    case["lone_stfs"] = [(ppdu, gap, PREAMBLE_DBFS) for ppdu, gap, _ in case["lone_stfs"]]
    return case


CASES = {}
for bw in (80, 160, 320):
    for cp in ("1/16", "1/8", "1/4"):
        for mask in MASKS:
            CASES[f"b{bw}_{CP_NAMES[cp]}_{mask}"] = dense(bw, cp, mask, 4000 + len(CASES),
                                                         ROUNDS[bw])
CASES["lone_80"] = lone_ahead(80, 8, 4100, list(SNRS_DB) * 2)
CASES["lone_m1_80"] = lone_ahead(80, 4, 4101, SNRS_DB, mask="m1")
CASES["lone_320"] = lone_ahead(320, 4, 4102, SNRS_DB)
CASES["lone_noisy_80"] = noisy_lone(80, 3, 4103)
CASES["lone_noisy_320"] = noisy_lone(320, 2, 4104)

"""Dense channels: equal taps at every delay up to the delay-spread limit of the CP."""
from dv.model import air
from dv.tests.cases import robust

# Delay-spread limits in samples (specification, operating limits)
SPREAD_LIMIT = {(80, "1/4"): 113, (320, "1/8"): 200, (320, "1/4"): 453}
PREAMBLE_DBFS = -22.0


def dense_ppdu(bw, cp):
    """One BPSK symbol through a new channel of equal Rayleigh taps at delays 0 to the limit."""
    return {"n_ss": 1, "modulation": "bpsk", "cp": cp, "n_sym": 1,
            "channel": {"kind": "uniform", "taps": SPREAD_LIMIT[bw, cp] + 1}}


def dense(bw, seed, cps, snrs, **case):
    """PPDUs of the given CPs and SNRs, N samples of noise apart, preamble at -22 dBFS.

    On such a channel T0 may sit on any path, so T0 is only asked to lie within
    the longest delay of the case.
    """
    n_fft = air.NUMEROLOGY[bw].n_fft
    return dict({"bw": bw, "seed": seed, "preamble_dbfs": PREAMBLE_DBFS, "snr_db": list(snrs),
                 "gap_us": n_fft / bw, "ppdus": [dense_ppdu(bw, cp) for cp in cps],
                 "t0_spread": max(SPREAD_LIMIT[bw, cp] for cp in cps)}, **case)


def dense_behind_lone_stfs(count, seed, snrs):
    """The lone STFs of the robustness case at 80 MHz, each ahead of a dense CP 1/4 PPDU."""
    lone = robust.lone_stfs(count, seed, bw=80)
    return dense(80, seed, ["1/4"] * count, snrs, lead_us=lone["lead_us"],
                 gap_us=lone["gap_us"], lone_stfs=lone["lone_stfs"])


CASES = {
    "cp4_80": dense(80, 191, ["1/4"] * 24, [10.0] * 12 + [20.0] * 6 + [30.0] * 6),
    "cp4_cp8_320": dense(320, 192, ["1/4", "1/8"] * 8, [20.0, 20.0, 30.0, 30.0] * 4),
    "lone_cp4_80": dense_behind_lone_stfs(16, 193, [20.0, 30.0] * 8),
}

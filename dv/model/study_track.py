"""Model figures of the decision-directed update: tap EVM with the update on and off."""
import argparse
import math
import os
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import accuracy, air, channel, rx, stimulus, tx

# The accuracy target's conditions: 4x4 4096-QAM, 16 taps, 40 dB, 2048 points,
# 200 data symbols, channel drawn as in the midamble cases
TRACKING = {"bw": 320, "snr_db": 40.0, "taps": 16, "seed": 124}
QAM4096 = {"n_ss": 4, "modulation": "qam4096", "cp": "1/16", "n_sym": 200}
QAM64 = dict(QAM4096, modulation="qam64")
LAST_SYMBOLS = 32

# Each study: case, then the receptions of its samples as (row name, update
# on, midambles used, gate). The gate is the specification's (True), none
# (False), or a dict of the study settings of track.settings.
SMALLER = {"gate_shift": 4}
FORMER = {"gate_error": 1e-3}
ERRORS = [1e-3, 1e-2, 1e-1, 0.3]
WITH_MIDAMBLES = [("M = 32", False, True, True), ("M = 32 + update", True, True, True),
                  ("gated at mu + 4", True, True, SMALLER)]
ALONE = ([("no tracking", False, False, True), ("update alone", True, False, True)] +
         [(f"gate at {error:g}", True, False, {"gate_error": error}) for error in ERRORS] +
         [("update, no gate", True, False, False), ("gated at mu + 4", True, False, SMALLER),
          ("0.001 per stream", True, False, dict(FORMER, gate_form="stream")),
          ("0.001 on the mean", True, False, dict(FORMER, gate_form="mean"))])
ON_OFF = [("update off", False, False, True), ("update on", True, False, True),
          ("gate at 0.001", True, False, FORMER), ("update, no gate", True, False, False),
          ("gated at mu + 4", True, False, SMALLER)]
STATIC_80 = stimulus.load_case("track.static_on_80")
STUDIES = {
    "static_m32": (dict(TRACKING, ppdus=[dict(QAM4096, mid=32)]), WITH_MIDAMBLES),
    "doppler_m32": (dict(TRACKING, doppler_hz=100.0, ppdus=[dict(QAM4096, mid=32)]),
                    WITH_MIDAMBLES),
    "benefit_m32": (dict(TRACKING, doppler_hz=100.0, ppdus=[dict(QAM64, mid=32)]),
                    [("no tracking", False, False, True)] + WITH_MIDAMBLES +
                    [("gate at 0.001", True, True, FORMER)]),
    "benefit_alone": (dict(TRACKING, doppler_hz=100.0, ppdus=[QAM64]), ALONE),
    "benefit_alone_125": (dict(TRACKING, doppler_hz=100.0, seed=125, ppdus=[QAM64]), ALONE),
    "benefit_alone_126": (dict(TRACKING, doppler_hz=100.0, seed=126, ppdus=[QAM64]), ALONE),
    "requirements": (stimulus.load_case("mimo.qam4096_80_short"), ON_OFF),
    "requirements_two": (stimulus.load_case("mimo.qam4096_80"), ON_OFF),
    "static_80": (STATIC_80, ON_OFF),
    "static_80_143": (dict(STATIC_80, seed=143), ON_OFF),
    "static_80_144": (dict(STATIC_80, seed=144), ON_OFF),
}


def resolve(case):
    case = dict(stimulus.DEFAULTS, **case)
    case["ppdus"] = [dict(stimulus.PPDU_DEFAULTS, **ppdu) for ppdu in case["ppdus"]]
    return case


def samples_of(case):
    """The case's PPDUs through its channel, drawn exactly as the stimulus draws them."""
    rng = np.random.default_rng(case["seed"])
    ppdus, channels = [], []
    for index, spec in enumerate(case["ppdus"]):
        modulation = stimulus.code(spec["modulation"], air.MOD_NAMES)
        cp = stimulus.code(spec["cp"], stimulus.CP_CODES)
        hdr = air.header_bits(**stimulus.header_fields(spec, modulation, cp))
        ppdu = tx.build(case["bw"], spec["n_ss"], modulation, cp, spec["n_sym"], spec["ldpc"],
                        seed=case["seed"] * 1000 + index, hdr_bits=hdr, mid=spec["mid"])
        ppdus.append(ppdu)
        if case["doppler_hz"]:
            channels.append(channel.FadingTaps(rng, case["doppler_hz"], ppdu.num.sample_rate,
                                               case["taps"], case["profile"], case["decay_db"],
                                               rank=case["rank"]))
        else:
            channels.append(channel.rayleigh_taps(rng, case["taps"], case["profile"],
                                                  case["decay_db"], rank=case["rank"],
                                                  fading=case["fading"]))
    gaps = np.broadcast_to(np.asarray(case["gap_us"], dtype=float), (len(ppdus),)).tolist()
    samples, truths, _ = channel.front_end(
        ppdus, rng, channels, gaps, lead_us=case["lead_us"], cfo_hz=case["cfo_hz"],
        offset_ppm=case["offset_ppm"], snr_db=case["snr_db"], level_dbfs=case["level_dbfs"],
        dead=case["dead"])
    return ppdus, truths, samples


def tap_evm(results, ppdus, truths, num, last=None):
    """EVM on the Q8 grid as the stimulus counts it, whole and over the last symbols."""
    whole, tail = accuracy.BlockEvm(), accuracy.BlockEvm()
    for ppdu, result in zip(ppdus, stimulus.match(results, truths, num)):
        if result is None or result.reason != rx.REASON_OK:
            raise RuntimeError("the model did not receive a PPDU of the study")
        scale = stimulus.unit(ppdu.bits_per_tone)
        for symbol in range(ppdu.n_sym):
            x = np.round(result.x[symbol] * scale)
            ideal = np.round(ppdu.points[symbol] * scale)
            whole.add(0, x, ideal)
            if last is not None and symbol >= ppdu.n_sym - last:
                tail.add(0, x, ideal)
    return whole.whole_db(), (tail.whole_db() if tail.power else math.nan)


def run_study(name, mus):
    """Rows of one study: whole and last-symbol EVM per step exponent, and the
    tones skipped by the gate at the first one."""
    case, rows = STUDIES[name]
    case = resolve(case)
    ppdus, truths, samples = samples_of(case)
    num = air.NUMEROLOGY[case["bw"]]
    out = []
    for row, update, midambles, gate in rows:
        figures = []
        for mu in mus if update else mus[:1]:
            cfg = None
            if update:
                cfg = dict({"enable": 1, "mu": mu, "gate": gate is not False},
                           **(gate if isinstance(gate, dict) else {}))
            results = rx.receive(samples, case["bw"], {"midambles": midambles, "track": cfg})
            figures.append(tap_evm(results, ppdus, truths, num, LAST_SYMBOLS))
            if len(figures) == 1:
                skipped = sum(r.info.get("track_skipped", 0) for r in results)
                updated = sum(r.info.get("track_updated", 0) for r in results)
        if not update:
            figures = figures * len(mus)
        out.append((row, figures, skipped, updated))
    return name, case, out


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mu", type=int, nargs="+", default=[4, 2],
                        help="step exponents of the update")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    parser.add_argument("studies", nargs="*", default=list(STUDIES))
    args = parser.parse_args(argv)

    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        done = list(pool.map(run_study, args.studies, [args.mu] * len(args.studies)))
    print(f"Tap EVM in dB of the model, acquired, whole PPDU / last {LAST_SYMBOLS} data symbols, "
          "per step exponent mu; the skipped tones are the gate's at the first mu")
    for name, case, rows in done:
        spec = case["ppdus"][0]
        print(f"{name}: {case['bw']} MHz, {spec['n_ss']} streams, {spec['modulation']}, "
              f"{len(case['ppdus'])} PPDU(s) of {spec['n_sym']} symbols, M = {spec['mid']}, "
              f"Doppler {case['doppler_hz']} Hz, {case['taps']} taps, {case['snr_db']} dB, "
              f"seed {case['seed']}")
        for row, figures, skipped, updated in rows:
            cells = "  ".join(f"mu {mu}: {whole:7.2f} / {tail:7.2f}"
                              for mu, (whole, tail) in zip(args.mu, figures))
            gated = f"  skipped {skipped} of {skipped + updated}" if skipped + updated else ""
            print(f"  {row:18s} {cells}{gated}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

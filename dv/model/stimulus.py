"""Stimulus and expected files of one test case for the top-level testbench."""
import argparse
import hashlib
import importlib
import json
import math
import pkgutil
import sys
from pathlib import Path

import numpy as np

from . import accuracy, air, channel, rx, tx

DEFAULTS = {
    "bw": 80,
    "ppdus": [{}],          # per PPDU: n_ss, modulation, cp, n_sym, ldpc, bad_crc, keep_symbols
    "gap_us": 16.0,         # one value, or one per PPDU
    "lead_us": 8.0,
    "snr_db": 40.0,         # one value, or one per PPDU with preamble_dbfs
    "taps": 4,
    "profile": "exponential",
    "decay_db": 1.0,
    "rank": None,
    "cfo_hz": 0.0,
    "offset_ppm": 0.0,
    "level_dbfs": -15.0,
    "dead": (),
    "ant_mask": 0xF,
    "llr_shift": 4,
    "smooth_off": 0,
    "repeat": 1,
    "seed": 1,
    "then": None,           # second carrier: overrides of these keys, committed mid-run
    "llr_hold": None,       # decoder stall: ppdu, from_end_us (start after its last sample), us
    "rpt_hold": 0,          # report reader held until every PPDU has ended
    "fading": "rayleigh",   # or "phase": every tap keeps its power, random phase
    "ideal_check": None,    # EVM bound against the ideal-timing model; None: accuracy cases only
    "ideal_margin_db": None,  # that bound's margin, EVM_MARGIN_DB when None
    "t0_truth_check": False,  # reported T0 against the true first path
    "t0_truth_range": None,   # lowest and highest T0 less the first path, compact channel's when None
    "overlap": 0,           # each PPDU's STF must arrive before the previous one's TLAST
    "irq_enable": None,     # IRQ_ENABLE of the run, PPDU_DONE when None
    "abort_beats": None,    # abort beats the run must show
    "doppler_hz": 0.0,      # maximum Doppler frequency of a time-varying channel, 0 static
    "lone_stfs": (),        # STFs with nothing behind: (PPDU after it, gap in samples, dBFS)
    "preamble_dbfs": None,  # every antenna's preamble at this level, in place of level_dbfs
    "noise_lsb": None,      # noise in LSB rms per antenna, in place of snr_db (with preamble_dbfs)
    "sure_mismatch_fraction": None,  # share of sure soft bits allowed wrong, SURE_MISMATCH_FRACTION
    "hdr_zero_tone": None,  # tone whose header estimate must round to zero on every antenna
    "t0_spread": None,      # longest delay of a channel of many equal paths (report tolerances)
}
PPDU_DEFAULTS = {"n_ss": 1, "modulation": "bpsk", "cp": 2, "n_sym": 4, "ldpc": 0,
                 "bad_crc": False, "keep_symbols": None, "hdr_answer": "on_time",
                 "may_overflow": False, "must_overflow": False, "hdr_fields": None,
                 "mid": 0,  # midamble period in data symbols (0, 16, 32 or 64)
                 "track": None,  # decision-directed update: {"enable": 1, "mu": 4}
                 "track_during": None,  # TRACK written in the middle of the PPDU, not taken
                 "cut_at": None,     # samples kept from T0, the rest of the PPDU silent
                 "cut_symbol": None,  # silent from the first sample of this data symbol
                 "may_miss": False,  # neither detected nor reported is allowed
                 "hdr_after": None,  # answer this many cycles after the request's last beat
                 "hdr_timeout": None,  # HDR_TIMEOUT written ahead of this PPDU
                 "enable_off_stf": None, "enable_on_stf": None,  # CTRL.ENABLE at STF samples
                 "channel": None}    # shaped channel in place of the case's taps (channel.shaped_taps)
CP_CODES = {"1/16": 0, "1/8": 1, "1/4": 2}
NO_ANSWER = -1
MAY_MISS = -2
HDR_TIMEOUT_CYCLES = 1440
LATE_INSIDE_NEXT = 150

TAIL_SYMBOLS = 32
TRACK_MU_RESET = 4

SURE_MARGIN = 1.5
SURE_MISMATCH_FRACTION = 1e-3
SAT_MARGIN = 2.0
RSSI_TOL_QDB = 4
SNR_TOL_QDB = 8
CFO_TOL_HZ = 2000.0
EVM_MARGIN_DB = 0.5
EQ_COLUMNS = 20

# Bins over the DFT of the input samples: the feeder's gain of 8 over the
# FFT's 2^S (FFT unit page)
BIN_SCALE = {512: 8 / 64, 1024: 8 / 64, 2048: 8 / 128}
# Largest part of a header estimate, in bin LSB, taken to round to zero in
# the design, which leaves 0.05 LSB for the FFT's own rounding
ZERO_ESTIMATE_MAX = 0.45

# Allowed T0 error against the first path on a compact channel (specification, symbol timing)
T0_EARLY_TOL = 2
T0_LATE_TOL = 1
HEX = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)


def load_case(name):
    set_name, _, case_name = name.partition(".")
    module = importlib.import_module(f"dv.tests.cases.{set_name}")
    case = dict(DEFAULTS, **module.CASES[case_name])
    case["ppdus"] = [dict(PPDU_DEFAULTS, **ppdu) for ppdu in case["ppdus"]]
    if case["then"] is not None:
        later = dict(case, then=None, **case["then"])
        later["ppdus"] = [dict(PPDU_DEFAULTS, **ppdu) for ppdu in later["ppdus"]]
        case["then"] = later
    return case


def list_cases():
    import dv.tests.cases as cases
    names = []
    for info in pkgutil.iter_modules(cases.__path__):
        module = importlib.import_module(f"dv.tests.cases.{info.name}")
        names += [f"{info.name}.{case}" for case in module.CASES]
    return names


def code(value, table):
    return table[value] if isinstance(value, str) else int(value)


def generate(case):
    """Build the PPDUs, run the channel and the model; returns everything the writer needs."""
    rng = np.random.default_rng(case["seed"])
    bw = case["bw"]
    ppdus, channels, truncate = [], [], []
    for index, spec in enumerate(case["ppdus"]):
        modulation = code(spec["modulation"], air.MOD_NAMES)
        cp = code(spec["cp"], CP_CODES)
        hdr = air.header_bits(**header_fields(spec, modulation, cp))
        if spec["bad_crc"]:
            hdr[40] ^= 1
        ppdu = tx.build(bw, spec["n_ss"], modulation, cp, spec["n_sym"], spec["ldpc"],
                        seed=case["seed"] * 1000 + index, hdr_bits=hdr, mid=spec["mid"])
        ppdus.append(ppdu)
        if case["doppler_hz"] and case["fading"] != "rayleigh":
            raise ValueError("a Doppler channel fades as Rayleigh only")
        if spec["channel"] is not None:
            channels.append(channel.shaped_taps(rng, spec["channel"], ppdu.num.n_fft))
        elif case["doppler_hz"]:
            channels.append(channel.FadingTaps(rng, case["doppler_hz"], ppdu.num.sample_rate,
                                               case["taps"], case["profile"], case["decay_db"],
                                               rank=case["rank"]))
        else:
            channels.append(channel.rayleigh_taps(rng, case["taps"], case["profile"],
                                                  case["decay_db"], rank=case["rank"],
                                                  fading=case["fading"]))
        if spec["keep_symbols"] is not None:
            truncate.append(ppdu.t0 + ppdu.num.data_start(spec["keep_symbols"], cp, spec["mid"],
                                                          spec["n_ss"]))
        elif spec["cut_at"] is not None:
            truncate.append(ppdu.t0 + spec["cut_at"])
        elif spec["cut_symbol"] is not None:
            truncate.append(ppdu.t0 + ppdu.num.data_start(spec["cut_symbol"], cp, spec["mid"],
                                                          spec["n_ss"]) - ppdu.num.cp_len(cp))
        else:
            truncate.append(None)
    gaps = np.broadcast_to(np.asarray(case["gap_us"], dtype=float), (len(ppdus),)).tolist()
    samples, truths, info = channel.front_end(
        ppdus, rng, channels, gaps, lead_us=case["lead_us"], cfo_hz=case["cfo_hz"],
        offset_ppm=case["offset_ppm"], snr_db=case["snr_db"], level_dbfs=case["level_dbfs"],
        dead=case["dead"], truncate=truncate, preamble_dbfs=case["preamble_dbfs"],
        noise_lsb=case["noise_lsb"])
    if case["lone_stfs"]:
        add_lone_stfs(samples, truths, case, air.NUMEROLOGY[bw])
    options = {"ant_mask": case["ant_mask"], "llr_shift": case["llr_shift"],
               "smooth": False if case["smooth_off"] else "auto"}
    if any(spec["track"] for spec in case["ppdus"]):
        options["track"] = [(truth["t0"], spec["track"]) for truth, spec in zip(truths, case["ppdus"])]
    results = rx.receive(samples, bw, options)
    if case["hdr_zero_tone"] is not None:
        check_zero_estimate(results, case, air.NUMEROLOGY[bw])

    # The same PPDUs with every window placed from the true first path
    paired = match(results, truths, air.NUMEROLOGY[bw], case["t0_spread"])
    info["ideal"] = [tones_only(rx.receive_ideal(samples, bw, truth["t0"], result, options))
                     if result is not None and result.reason == rx.REASON_OK else None
                     for truth, result in zip(truths, paired)]

    # And as acquired, with the preamble's weights kept through every midamble
    if tracking(case):
        options = dict(options, midambles=False)
        info["no_midambles"] = [tones_only(rx.receive_ideal(samples, bw, result.t0, result,
                                                            options))
                                if result is not None and result.reason == rx.REASON_OK else None
                                for result in paired]
    return ppdus, truths, samples, results, info


def check_zero_estimate(results, case, num):
    """Stop when a draw no longer puts the header estimate of the tone near zero everywhere."""
    index = np.searchsorted(num.occupied, case["hdr_zero_tone"])
    ants = rx.active({"ant_mask": case["ant_mask"]})
    for result in results:
        h = result.info["h_hdr"][ants, index] * BIN_SCALE[num.n_fft]
        largest = float(np.max(np.maximum(np.abs(h.real), np.abs(h.imag))))
        if largest > ZERO_ESTIMATE_MAX:
            raise ValueError(f"header estimate of tone {case['hdr_zero_tone']} reaches "
                             f"{largest:.3f} LSB, above {ZERO_ESTIMATE_MAX}")


def add_lone_stfs(samples, truths, case, num):
    """Add STFs with no LTF behind, each through a flat channel of random phase per antenna.

    Each ends its gap of samples before the STF of the PPDU that it names.
    """
    rng = np.random.default_rng(case["seed"] + 7919)
    n_fft = num.n_fft
    stf = tx.build(case["bw"], seed=0).waveform[0, :n_fft]
    stf = stf / np.sqrt(np.mean(np.abs(stf) ** 2))
    for ppdu, gap, level_dbfs in case["lone_stfs"]:
        end = truths[ppdu]["t0"] - 5 * n_fft // 4 - gap
        phases = np.exp(2j * np.pi * rng.random(4))[:, None]
        added = samples[:, end - n_fft:end] + phases * stf * channel.level_gain(1.0, level_dbfs)
        samples[:, end - n_fft:end] = (np.clip(np.rint(added.real), -channel.FULL_SCALE,
                                               channel.SAMPLE_MAX)
                                       + 1j * np.clip(np.rint(added.imag), -channel.FULL_SCALE,
                                                      channel.SAMPLE_MAX))


def tones_only(result):
    """A second reception without its soft bits, of which only the tones are written."""
    result.soft = result.margin = result.llr = None
    return result


def tracking(case):
    """A case with midambles or a time-varying channel, which reports EVM per block."""
    return bool(case["doppler_hz"]) or any(spec["mid"] for spec in case["ppdus"])


def updated(case):
    """A case that sets the decision-directed update of some PPDU."""
    return any(spec["track"] is not None or spec["track_during"] is not None
               for spec in case["ppdus"])


def track_word(cfg):
    """TRACK register value of an update setting: UPDATE_EN in bit 0, MU in bits 7:4."""
    if cfg is None:
        return TRACK_MU_RESET << 4
    return (1 if cfg.get("enable") else 0) | (int(cfg.get("mu", TRACK_MU_RESET)) << 4)


def ideal_check(case):
    """The accuracy target's conditions, unless the case says otherwise."""
    if case["ideal_check"] is not None:
        return bool(case["ideal_check"])
    return (case["snr_db"] == 40.0 and case["taps"] == 16 and case["profile"] == "exponential"
            and case["ant_mask"] == 0xF and not case["dead"] and case["rank"] is None
            and all(spec["n_ss"] == 4 for spec in case["ppdus"]))


def ideal_margin(case):
    return EVM_MARGIN_DB if case["ideal_margin_db"] is None else float(case["ideal_margin_db"])


def truth_early(case):
    """Samples that the reported T0 may lie before the true first path."""
    return T0_EARLY_TOL if case["t0_truth_range"] is None else -int(case["t0_truth_range"][0])


def truth_late(case):
    """Samples that the reported T0 may lie after the true first path."""
    return T0_LATE_TOL if case["t0_truth_range"] is None else int(case["t0_truth_range"][1])


def header_fields(spec, modulation, cp):
    """Header fields sent, where hdr_fields replaces the PPDU's own over the same waveform."""
    fields = {"n_ss": spec["n_ss"], "modulation": modulation, "cp": cp, "n_sym": spec["n_sym"],
              "ldpc": spec["ldpc"], "mid": spec["mid"]}
    if spec["hdr_fields"] is not None:
        fields.update(spec["hdr_fields"])
        fields["modulation"] = code(fields["modulation"], air.MOD_NAMES)
        fields["cp"] = code(fields["cp"], CP_CODES)
    fields["mid"] = air.MID_CODES[fields["mid"]]
    return fields


def header_in_range(fields, ant_mask, bw=80):
    if not (fields["n_ss"] <= bin(ant_mask & 0xF).count("1") and fields["modulation"] != 7
            and fields["cp"] != 3 and 1 <= fields["n_sym"] <= 512):
        return False
    return air.NUMEROLOGY[bw].payload_fits(fields["n_sym"], fields["cp"],
                                           air.MID_PERIODS[fields["mid"]], fields["n_ss"])


def expected_reason(spec, ant_mask=0xF, bw=80):
    if spec["must_overflow"]:
        return rx.REASON_OVERFLOW
    if spec["hdr_answer"] != "on_time":
        return rx.REASON_TIMEOUT
    if spec["bad_crc"]:
        return rx.REASON_CRC
    fields = header_fields(spec, code(spec["modulation"], air.MOD_NAMES), code(spec["cp"], CP_CODES))
    if not header_in_range(fields, ant_mask, bw):
        return rx.REASON_RANGE
    if (spec["keep_symbols"] is not None or spec["cut_at"] is not None
            or spec["cut_symbol"] is not None):
        return rx.REASON_SIG_LOSS
    return rx.REASON_OK


def acquisition_tolerances(case, num):
    """T0 and CFO tolerances of the report lines, in samples and NCO steps.

    On a channel of many equal paths (t0_spread) the window energy is nearly
    flat, and the design's timing reference, turned through a 14-bit step and
    an 8-bit phase table where the model's is exact, can put the peak on
    another path. There the design's T0 need only lie within the longest delay
    of the model's, and its CFO within a quarter of a tone, because the two
    measure the fine CFO on the labels of different paths, each with its own
    noise.
    """
    if case["t0_spread"] is not None:
        return int(case["t0_spread"]), 2 ** 30 // num.n_fft
    return max(2, num.n_fft // 256), int(round(CFO_TOL_HZ / num.sample_rate * 2 ** 32))


def match(results, truths, num, late=None):
    """Pair each sent PPDU with the model's result whose T0 lies from N/8 before its first
    path to late samples after it (N/8 when None)."""
    early = num.n_fft // 8
    late = early if late is None else late
    paired = []
    for truth in truths:
        found = [r for r in results if -early <= r.t0 - truth["t0"] <= late]
        paired.append(found[0] if found else None)
    return paired


def sample_lines(samples, per_9):
    """samples.hex text of one carrier: one line per clock cycle."""
    n_samples = samples.shape[1]
    cycles = channel.cycles_for(n_samples, per_9)
    valid = channel.valid_pattern(cycles, per_9)
    re = samples.real.astype(np.int64) & 0xFFF
    im = samples.imag.astype(np.int64) & 0xFFF
    words = (re << 12) | im
    lines = np.full((cycles, 26), ord("0"), dtype=np.uint8)
    lines[:, 25] = ord("\n")
    rows = np.flatnonzero(valid)[:n_samples]
    lines[rows, 0] = ord("1")
    for antenna in range(4):
        column = 1 + 6 * (3 - antenna)
        for digit in range(6):
            nibble = (words[antenna] >> (4 * (5 - digit))) & 0xF
            lines[rows, column + digit] = HEX[nibble]
    return lines.tobytes(), cycles


def integer_lines(rows, chunk=1 << 16):
    """Text of integer rows, one line each with single spaces, without the last newline."""
    return "\n".join(line_block(rows[first:first + chunk]) for first in range(0, len(rows), chunk))


def line_block(rows):
    rows = np.asarray(rows, dtype=np.int64)
    magnitude = np.abs(rows)
    places = len(str(int(magnitude.max())))
    width = places + 2

    # Fixed fields right-aligned, padding as zero bytes that are dropped at the end
    text = np.zeros(rows.shape + (width,), dtype=np.uint8)
    text[..., -1] = ord(" ")
    text[:, -1, -1] = ord("\n")
    length = np.zeros(rows.shape, dtype=np.int64)
    rest = magnitude.astype(np.int32) if places < 10 else magnitude
    for place in range(places):
        shown = (rest > 0) | (place == 0)
        length += shown
        rest, digit = np.divmod(rest, 10)
        text[..., width - 2 - place] = (digit.astype(np.uint8) + ord("0")) * shown
    sign = np.where(rows < 0, ord("-"), 0).astype(np.uint8)
    np.put_along_axis(text, (width - 2 - length)[..., None], sign[..., None], axis=-1)
    flat = text.reshape(-1)
    return flat[flat != 0].tobytes().decode()[:-1]


def nco_step(cycles_per_sample):
    step = int(round(cycles_per_sample * 2 ** 32))
    return (step + 2 ** 31) % 2 ** 32 - 2 ** 31


def unit(m):
    return 256.0 / air.constellation_scale(m)


def header_latency(spec, truths, index, num):
    """Answer latency of the header decoder model in cycles, 0 for its default."""
    if spec["hdr_answer"] == "none":
        return NO_ANSWER
    if spec["hdr_after"] is not None:
        return spec["hdr_after"]
    if spec["hdr_answer"] != "late":
        return 0

    # A late answer lands while the next PPDU's request is outstanding, so that
    # the block must drop it by its number and still take the right one.
    if index + 1 < len(truths):
        distance = truths[index + 1]["t0"] - truths[index]["t0"]
        return distance * 9 // num.valid_per_9 + LATE_INSIDE_NEXT
    return 2 * HDR_TIMEOUT_CYCLES


def write(case, out):
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    carriers = [case] + ([case["then"]] if case["then"] is not None else [])

    stream, ppdu_lines, report_lines, llr_lines, eq_lines = [], [], [], [], []
    track_lines = []
    tail_error = tail_power = 0.0
    samples_per_pass = 0
    error_power = ideal_power = 0.0
    timed_error_power = 0.0
    timed_complete = True
    blocks, blocks_kept = accuracy.BlockEvm(), accuracy.BlockEvm()
    kept_complete = True
    sure_bits = 0
    sat_bits = 0
    midambles = 0
    smoothed = 0
    warnings = []
    cycles = 0
    offset = 0
    index = 0
    commit_at = 0
    extra = {}
    for number, carrier in enumerate(carriers):
        ppdus, truths, samples, results, info = generate(carrier)
        num = air.NUMEROLOGY[carrier["bw"]]
        paired = match(results, truths, num, carrier["t0_spread"])
        text, carrier_cycles = sample_lines(samples, num.valid_per_9)
        stream.append(text)
        cycles += carrier_cycles
        t0_tol, cfo_tol = acquisition_tolerances(carrier, num)

        # Second carrier: commit in the middle of the first carrier's last PPDU
        if number == 1:
            extra["bw_next"] = num.bw_code
            extra["commit_at"] = int(commit_at)
        commit_at = offset + (truths[-1]["t0"] + truths[-1]["last"]) // 2

        if carrier["llr_hold"] is not None:
            hold = carrier["llr_hold"]
            start = truths[hold["ppdu"]]["last"] + round(hold["from_end_us"] * 1e-6 * num.sample_rate)
            extra["llr_hold_at"] = int(offset + max(0, start))
            extra["llr_hold_cycles"] = int(round(hold["us"] * 360))

        for local, (ppdu, truth, result, spec) in enumerate(zip(ppdus, truths, paired,
                                                                carrier["ppdus"])):
            reason = expected_reason(spec, carrier["ant_mask"], carrier["bw"])
            alternative = rx.REASON_OVERFLOW if spec["may_overflow"] else -1
            if spec["may_miss"]:
                alternative = MAY_MISS
            stf_start = truth["t0"] + offset - 5 * num.n_fft // 4
            for key in ("enable_off_stf", "enable_on_stf"):
                if spec[key] is not None:
                    extra[f"{key[:-4]}_{index}"] = int(stf_start + spec[key])
            if spec["hdr_timeout"] is not None:
                extra[f"hdr_timeout_{index}"] = int(spec["hdr_timeout"])
            if spec["cut_symbol"] is not None:
                extra[f"kept_symbols_{index}"] = int(spec["cut_symbol"])
            fields = air.header_fields(ppdu.hdr_bits)
            ppdu_lines.append(f"{index} {air.bits_to_hex(ppdu.hdr_bits)} {fields['n_ss']} "
                              f"{fields['modulation']} {fields['cp']} {fields['n_sym']} "
                              f"{fields['ldpc']} {reason} {truth['t0'] + offset} "
                              f"{truth['last'] + offset} {num.bw_code} {alternative} "
                              f"{header_latency(spec, truths, local, num)}")
            index += 1

            # Update settings and the model's gated tones, -1 where it has no count
            skipped = near = -1
            if result is not None and result.reason == rx.REASON_OK:
                skipped = result.info.get("track_skipped", 0)
                near = result.info.get("track_near", 0)
            during = -1 if spec["track_during"] is None else track_word(spec["track_during"])
            track_lines.append(f"{index - 1} {track_word(spec['track'])} {during} {skipped} {near}")
            if result is None:
                warnings.append(f"PPDU {index - 1}: the model did not acquire it")
                continue
            smoothed += int(bool(result.info["smooth"]))
            if result.reason != reason and reason not in (rx.REASON_TIMEOUT, rx.REASON_OVERFLOW):
                warnings.append(f"PPDU {index - 1}: model reason {result.reason}, "
                                f"expected {reason}")
            if carrier["t0_truth_check"] and not (
                    -truth_early(carrier) <= result.t0 - truth["t0"] <= truth_late(carrier)):
                warnings.append(f"PPDU {index - 1}: model T0 {result.t0 - truth['t0']} samples "
                                f"from the first path")
            snr = " ".join(str(v) for v in result.snr_qdb)
            report_lines.append(f"{index - 1} {result.rssi_qdb} {snr} {nco_step(result.cfo)} "
                                f"{result.t0 + offset} {t0_tol} {cfo_tol}")

            # HDR soft bits and equalized tones
            data_tones = num.data
            hdr_noise = np.sqrt(1.0 / (2.0 * np.maximum(result.hdr_sinr, 1e-30)))
            hdr_llr = rx.saturate(result.hdr_soft)
            hdr_sure = (np.abs(result.hdr_x.real) >= SURE_MARGIN * hdr_noise) & (hdr_llr != 0)
            sure_bits += int(hdr_sure.sum())
            llr_lines.append(f"{index - 1} 2 0 0 {len(data_tones)} "
                             f"{air.bits_to_hex(ppdu.hdr_coded)} "
                             f"{air.bits_to_hex(hdr_llr < 0)} {air.bits_to_hex(hdr_sure)} "
                             f"{air.bits_to_hex(np.zeros_like(hdr_sure))}")
            for tone, value, ideal in zip(data_tones, result.hdr_x,
                                          air.map_bits(ppdu.hdr_coded, 1)):
                eq_lines.append(f"{index - 1} 2 0 {tone} {int(round(value.real * 256))} "
                                f"{int(round(value.imag * 256))} 0 0 0 0 0 0 "
                                f"{int(round(ideal.real * 256))} 0 0 0 0 0 0 0")
            # A PPDU that must overflow keeps its DATA lines for the beats before the abort
            if result.reason != rx.REASON_OK or reason not in (rx.REASON_OK, rx.REASON_OVERFLOW):
                continue

            # DATA soft bits and equalized tones
            if reason == rx.REASON_OK:
                midambles += air.midamble_count(ppdu.n_sym, ppdu.mid)
            timed = info["ideal"][local]
            if timed is None or timed.reason != rx.REASON_OK:
                timed_complete = False
                warnings.append(f"PPDU {index - 1}: the ideal-timing model did not receive it")
            m = ppdu.bits_per_tone
            scale = unit(m)
            noise = np.sqrt(1.0 / (2.0 * np.maximum(result.sinr_sym, 1e-30)))
            kept = info["no_midambles"][local] if "no_midambles" in info else None
            if "no_midambles" in info and (kept is None or kept.reason != rx.REASON_OK):
                kept_complete = False
                warnings.append(f"PPDU {index - 1}: the model without midambles did not receive it")
            eq_rows = np.zeros((ppdu.n_sym, len(data_tones), EQ_COLUMNS), dtype=np.int64)
            eq_rows[..., 0] = index - 1
            eq_rows[..., 1] = 7
            eq_rows[..., 2] = np.arange(ppdu.n_sym)[:, None]
            eq_rows[..., 3] = data_tones
            for symbol in range(ppdu.n_sym):
                for stream_index in range(ppdu.n_ss):
                    llr = result.llr[symbol, stream_index]
                    sure = ((result.margin[symbol, stream_index]
                             >= SURE_MARGIN * np.repeat(noise[symbol, stream_index], m)) & (llr != 0))
                    sure_bits += int(sure.sum())

                    # Soft bits far enough past the limit must come out saturated
                    saturated = sure & (np.abs(result.soft[symbol, stream_index]) >= SAT_MARGIN * 127)
                    sat_bits += int(saturated.sum())
                    llr_lines.append(f"{index - 1} 7 {symbol} {stream_index} {len(sure)} "
                                     f"{air.bits_to_hex(ppdu.bits[symbol, stream_index])} "
                                     f"{air.bits_to_hex(llr < 0)} {air.bits_to_hex(sure)} "
                                     f"{air.bits_to_hex(saturated)}")
                x = np.zeros((4, len(data_tones)), complex)
                ideal = np.zeros((4, len(data_tones)), complex)
                x[:ppdu.n_ss] = np.round(result.x[symbol] * scale)
                ideal[:ppdu.n_ss] = np.round(ppdu.points[symbol] * scale)
                error_power += np.sum(np.abs(x - ideal) ** 2)
                ideal_power += np.sum(np.abs(ideal) ** 2)
                if symbol >= ppdu.n_sym - TAIL_SYMBOLS:
                    tail_error += np.sum(np.abs(x - ideal) ** 2)
                    tail_power += np.sum(np.abs(ideal) ** 2)
                blocks.add(symbol, x, ideal)
                if kept_complete and kept is not None:
                    blocks_kept.add(symbol, np.round(kept.x[symbol] * scale), ideal[:ppdu.n_ss])
                if timed_complete:
                    on_time = np.round(timed.x[symbol] * scale)
                    timed_error_power += np.sum(np.abs(on_time - ideal[:ppdu.n_ss]) ** 2)
                rows = eq_rows[symbol]
                rows[:, 4:12:2], rows[:, 5:12:2] = x.real.T, x.imag.T
                rows[:, 12::2], rows[:, 13::2] = ideal.real.T, ideal.imag.T
            eq_lines.append(integer_lines(eq_rows.reshape(-1, EQ_COLUMNS)))
        offset += samples.shape[1]
        samples_per_pass += samples.shape[1]

    num = air.NUMEROLOGY[case["bw"]]
    evm = 10.0 * math.log10(error_power / ideal_power) if ideal_power else 0.0
    fraction = case["sure_mismatch_fraction"]
    if fraction is None:
        fraction = SURE_MISMATCH_FRACTION
    summary = {
        "bw": num.bw_code, "ant_mask": case["ant_mask"], "llr_shift": case["llr_shift"],
        "smooth_off": case["smooth_off"], "n_ppdu": index, "cycles": cycles,
        "repeat": case["repeat"], "evm_model_db": round(evm, 2),
        "evm_limit_db": round(evm + EVM_MARGIN_DB, 2), "sure_margin": SURE_MARGIN,
        "sure_bits": sure_bits,
        "sure_mismatch_max": int(math.floor(fraction * sure_bits)),
        "sat_bits": sat_bits,
        "sat_mismatch_max": int(math.floor(fraction * sat_bits)),
        "t0_tol": acquisition_tolerances(case, num)[0],
        "cfo_tol": acquisition_tolerances(case, num)[1],
        "rssi_tol_qdb": RSSI_TOL_QDB, "snr_tol_qdb": SNR_TOL_QDB, "seed": case["seed"],
        "rpt_hold": int(case["rpt_hold"]), "smoothed": smoothed,
        "overlap": int(case["overlap"]),
    }
    if case["lone_stfs"]:
        summary["lone_stfs"] = len(case["lone_stfs"])
    for key in ("irq_enable", "abort_beats"):
        if case[key] is not None:
            summary[key] = int(case[key])
    summary.update(extra)
    if case["t0_truth_check"]:
        summary["t0_truth_early"] = truth_early(case)
        summary["t0_truth_late"] = truth_late(case)

    # Channel tracking figures, with midambles used and kept out
    if any(tracking(carrier) for carrier in carriers):
        summary["doppler_hz"] = case["doppler_hz"]
        summary["midambles"] = midambles
        summary["evm_blocks"] = len(blocks.power)
        for block, value in enumerate(blocks.blocks_db()):
            summary[f"evm_block{block}_db"] = round(value, 2)
        if kept_complete and blocks_kept.power:
            summary["evm_nomid_db"] = round(blocks_kept.whole_db(), 2)
            for block, value in enumerate(blocks_kept.blocks_db()):
                summary[f"evm_nomid_block{block}_db"] = round(value, 2)

    # Decision-directed update: samples per pass, for the testbench's TRACK
    # writes, and the EVM of the last data symbols of each PPDU
    if any(updated(carrier) or tracking(carrier) for carrier in carriers):
        summary["track_samples"] = samples_per_pass
        summary["evm_tail_symbols"] = TAIL_SYMBOLS
        if tail_power:
            summary["evm_tail_model_db"] = round(10.0 * math.log10(tail_error / tail_power), 2)

    # Second EVM bound, against the model with its windows on the true first path
    if timed_complete and ideal_power:
        timed_evm = 10.0 * math.log10(timed_error_power / ideal_power)
        summary["evm_ideal_db"] = round(timed_evm, 2)
        if ideal_check(case):
            summary["evm_ideal_limit_db"] = round(timed_evm + ideal_margin(case), 2)
    elif ideal_check(case):
        raise RuntimeError("no ideal-timing EVM for a case that is bounded by it")
    (out / "samples.hex").write_bytes(b"".join(stream))
    (out / "ppdu.txt").write_text("\n".join(ppdu_lines) + "\n")
    (out / "report.txt").write_text("\n".join(report_lines) + "\n" if report_lines else "")
    (out / "llr.txt").write_text("\n".join(llr_lines) + "\n" if llr_lines else "")
    (out / "eq.txt").write_text("\n".join(eq_lines) + "\n" if eq_lines else "")
    (out / "summary.txt").write_text("".join(f"{k} {v}\n" for k, v in summary.items()))
    track_file = out / "track.txt"
    if any(updated(carrier) for carrier in carriers):
        track_file.write_text("\n".join(track_lines) + "\n")
    else:
        track_file.unlink(missing_ok=True)
    return summary, warnings


def stimulus_key(case):
    """Hash of the model's sources and the resolved case."""
    digest = hashlib.sha256()
    for source in sorted(Path(__file__).parent.glob("*.py")):
        digest.update(source.name.encode())
        digest.update(source.read_bytes())
    digest.update(json.dumps(case, sort_keys=True, default=str).encode())
    return digest.hexdigest()


def cached(out, key, case):
    out = Path(out)
    stamp = out / "stimulus.key"
    files = ("samples.hex", "ppdu.txt", "report.txt", "llr.txt", "eq.txt", "summary.txt")
    if updated(case) or (case["then"] is not None and updated(case["then"])):
        files += ("track.txt",)
    return (stamp.exists() and stamp.read_text().strip() == key
            and all((out / name).exists() for name in files))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", help="case name, <set>.<case>")
    parser.add_argument("--out", help="output folder")
    parser.add_argument("--list", action="store_true", help="list the cases")
    parser.add_argument("--cache", action="store_true",
                        help="keep the files in --out when their key matches")
    args = parser.parse_args(argv)
    if args.list:
        print("\n".join(list_cases()))
        return 0
    if not args.case or not args.out:
        parser.error("--case and --out are required")
    case = load_case(args.case)
    key = stimulus_key(case)
    if args.cache and cached(args.out, key, case):
        print(f"{args.case}: stimulus of key {key[:16]} kept in {args.out}")
        return 0
    stamp = Path(args.out) / "stimulus.key"
    stamp.unlink(missing_ok=True)
    summary, warnings = write(case, args.out)
    stamp.write_text(key + "\n")
    for warning in warnings:
        print(f"warning: {warning}", file=sys.stderr)
    print(f"{args.case}: {summary['n_ppdu']} PPDUs, {summary['cycles']} cycles, "
          f"model EVM {summary['evm_model_db']} dB, ideal-timing model "
          f"{summary.get('evm_ideal_db', 'none')} dB, smoothing on in {summary['smoothed']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

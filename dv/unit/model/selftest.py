"""Self-test of the reference model."""
import sys
import tempfile
import time
from pathlib import Path

import numpy as np
from scipy.special import j0

from dv.model import air, channel, rx, stimulus, track, tx

checks = 0
failures = 0


def check(condition, message):
    global checks, failures
    checks += 1
    if not condition:
        failures += 1
        print(f"ERROR: {message}")


def flat_channel(rng, n_ss):
    taps = np.zeros((4, 4, 1), complex)
    taps[:, :, 0] = np.eye(4) + 0.3 * rng.standard_normal((4, 4))
    return taps


# Sequences against the air interface examples
check(list(air.s9_period()[:10]) == [0, 0, 0, 0, 0, 1, 1, 1, 1, 0], "S9 first outputs")
check(list(air.s7_period()[:8]) == [0, 0, 0, 0, 1, 1, 1, 0], "S7 first outputs")
check(list(air.bits_to_levels(np.array([0, 0, 0, 1, 1, 1, 1, 0]), 2)) == [-3, -1, 1, 3], "16-QAM Gray levels")
for bw, (data, pilots) in {80: (464, 16), 160: (928, 32), 320: (1856, 64)}.items():
    num = air.NUMEROLOGY[bw]
    check(len(num.data) == data and len(num.pilots) == pilots, f"tone counts at {bw} MHz")

# Header round trip through CRC and coding
rng = np.random.default_rng(5)
for trial in range(20):
    fields = {"n_ss": int(rng.integers(1, 5)), "modulation": int(rng.integers(0, 7)),
              "cp": int(rng.integers(0, 3)), "n_sym": int(rng.integers(1, 513)),
              "ldpc": int(rng.integers(0, 2 ** 13)), "mid": int(rng.integers(0, 4))}
    bits = air.header_bits(**fields)
    n_tones = len(air.NUMEROLOGY[(80, 160, 320)[trial % 3]].data)
    coded = air.header_encode(bits, n_tones)
    soft = -(2.0 * coded - 1.0) + 0.5 * rng.standard_normal(n_tones)
    decoded = air.header_decode(soft, n_tones)
    check(np.array_equal(decoded, bits), "header bits after coding")
    check(air.header_fields(decoded) == dict(fields, crc_ok=True), "header fields and CRC")
    decoded[int(rng.integers(0, 48))] ^= 1
    check(not air.header_fields(decoded)["crc_ok"], "CRC catches a flipped bit")

# Pilot tracker: each stream weighted by its own SINR, no normalization per pilot
num = air.NUMEROLOGY[80]
rng = np.random.default_rng(11)
expected = np.array([air.pilot_values(80, 3, stream) for stream in range(2)])
turn = np.exp(1j * (0.3 + 2e-3 * num.pilots))
sinr = 10.0 ** rng.uniform(1.0, 3.0, (2, len(num.pilots)))
x = expected * turn[None, :]
clean = rx.track(x, num.pilots, expected, num.pilots, sinr)
check(np.max(np.abs(rx.wrap(clean - np.angle(turn)))) < 1e-9, "tracker phase and slope, no noise")
check(np.allclose(rx.track(x, num.pilots, expected, num.pilots, 37.0 * sinr), clean),
      "tracker unchanged by a common SINR scale")
faded = x.copy()
faded[:, 3] *= np.exp(2.0j)
weak = sinr.copy()
weak[:, 3] = 1e-6
moved = rx.track(faded, num.pilots, expected, num.pilots, weak)
check(np.max(np.abs(rx.wrap(moved - clean))) < 1e-6, "a pilot faded on every stream counts less")
zero = weak.copy()
zero[:, 3] = 0.0
zero[0, 5] = -1e-3
check(np.allclose(rx.track(faded, num.pilots, expected, num.pilots, zero), clean),
      "a pilot of zero SINR on every stream is left out")

# Gate thresholds: the design's table against the error-rate rule, which also
# gives the former table at 10^-3
check(track.gate_table() == track.GATE_MFLOAT, "gate table against its error rate")
check({m: float(track.gate_db(m)) for m in track.GATE_DB} == track.GATE_DB, "gate table in dB")
check(track.gate_table(1e-3)[6] == (3192, 7) and track.gate_table(1e-3)[12] == (3147, 13),
      "gate rule at 10^-3 per axis")

# Noiseless loopback through the full receiver
for bw in (80, 160, 320):
    for modulation in range(7):
        n_ss = 1 + modulation % 4
        ppdu = tx.build(bw, n_ss, modulation, cp=modulation % 3, n_sym=2, seed=modulation)
        rng = np.random.default_rng(modulation)
        samples, truths, _ = channel.front_end([ppdu], rng, [flat_channel(rng, n_ss)], [16.0],
                                               snr_db=200.0)
        results = rx.receive(samples, bw)
        ok = len(results) == 1 and results[0].reason == rx.REASON_OK
        check(ok, f"loopback acquisition at {bw} MHz, modulation {modulation}")
        if ok:
            errors = int(np.sum((results[0].soft < 0) != ppdu.bits.astype(bool)))
            check(errors == 0, f"loopback {bw} MHz modulation {modulation}: {errors} bit errors")
            check(results[0].t0 == truths[0]["t0"], f"loopback T0 at {bw} MHz")

# Midamble positions against the air interface page's table
for bw, n_ss, cp, period, n_sym in ((80, 1, 2, 16, 33), (80, 2, 0, 16, 32), (160, 3, 1, 32, 70),
                                    (80, 4, 0, 64, 64), (80, 4, 1, 16, 16), (80, 2, 2, 32, 20)):
    num = air.NUMEROLOGY[bw]
    n_fft, c = num.n_fft, num.cp_len(cp)
    n_mid = {1: 1, 2: 2, 3: 4, 4: 4}[n_ss]
    count = (n_sym - 1) // period
    ppdu = tx.build(bw, n_ss, 1, cp=cp, n_sym=n_sym, seed=4, mid=period)
    mltf = tx.build(bw, n_ss, 1, cp=cp, n_sym=1, seed=4).waveform
    plain = tx.build(bw, n_ss, 1, cp=cp, n_sym=n_sym, seed=4).waveform
    check(air.header_fields(ppdu.hdr_bits)["mid"] == {16: 1, 32: 2, 64: 3}[period], "header M")
    check(ppdu.length == ppdu.t0 + 2 * n_fft + 25 * n_fft // 4 + n_sym * (n_fft + c)
          + count * n_mid * 5 * n_fft // 4, f"PPDU length, {n_ss} streams, M = {period}")
    placed = True
    for j in range(1, count + 1):
        for m in range(n_mid):
            first = (2 * n_fft + 25 * n_fft // 4 + j * period * (n_fft + c)
                     + ((j - 1) * n_mid + m) * 5 * n_fft // 4)
            placed &= num.mid_start(j, m, cp, period, n_ss) == first + n_fft // 4
            mltf_first = 2 * n_fft + (m + 1) * 5 * n_fft // 4
            placed &= np.array_equal(ppdu.waveform[:, ppdu.t0 + first:ppdu.t0 + first + 5 * n_fft // 4],
                                     mltf[:, ppdu.t0 + mltf_first:ppdu.t0 + mltf_first + 5 * n_fft // 4])
    for d in range(n_sym):
        first = 2 * n_fft + 25 * n_fft // 4 + d * (n_fft + c) + (d // period) * n_mid * 5 * n_fft // 4
        plain_first = 2 * n_fft + 25 * n_fft // 4 + d * (n_fft + c)
        placed &= num.data_start(d, cp, period, n_ss) == first + c
        placed &= np.array_equal(ppdu.waveform[:, ppdu.t0 + first:ppdu.t0 + first + n_fft + c],
                                 plain[:, ppdu.t0 + plain_first:ppdu.t0 + plain_first + n_fft + c])
    check(placed, f"MID and DATA symbols placed, {n_ss} streams, CP code {cp}, M = {period}, {n_sym} symbols")

# Midamble pass: a channel that changes at the midamble is followed only with it
num = air.NUMEROLOGY[80]
rng = np.random.default_rng(21)
ppdu = tx.build(80, 2, 2, cp=0, n_sym=24, seed=21, mid=16)
before, after = flat_channel(rng, 2), flat_channel(rng, 2)
switch = ppdu.t0 + num.mid_start(1, 0, 0, 16, 2) - num.n_fft // 4
waveform = np.concatenate([before[:, :, 0] @ ppdu.waveform[:, :switch],
                           after[:, :, 0] @ ppdu.waveform[:, switch:]], axis=1)
samples = np.concatenate([np.zeros((4, 1000)), waveform, np.zeros((4, 1000))], axis=1)
samples = channel.quantize(samples + channel.awgn(rng, samples.shape, 1e-5),
                           channel.level_gain(np.mean(np.abs(waveform) ** 2), -15.0))[0]
found = rx.receive(samples, 80)
check(len(found) == 1 and found[0].reason == rx.REASON_OK and found[0].info["midambles"] == 1,
      "PPDU with a midamble received")
if found:
    kept = rx.receive_ideal(samples, 80, found[0].t0, found[0], {"midambles": False})
    errors = [int(np.sum((r.soft[16:] < 0) != ppdu.bits[16:].astype(bool))) for r in (found[0], kept)]
    early = int(np.sum((found[0].soft[:16] < 0) != ppdu.bits[:16].astype(bool)))
    print(f"bit errors on a channel switched at the midamble: before it {early}, after it "
          f"{errors[0]} with the midamble, {errors[1]} without")
    check(early == 0 and errors[0] == 0, "no bit errors with the midamble's weights")
    check(errors[1] > 100, "the preamble's weights fail after the switch")
    check(np.allclose(found[0].sinr_sym[0], found[0].sinr)
          and not np.allclose(found[0].sinr_sym[16], found[0].sinr), "SINR of the pass each symbol used")

# Header length rule at the limit and one symbol past it, at each CP
for cp, limit in ((0, 399), (1, 400), (2, 412)):
    num = air.NUMEROLOGY[80]
    c = num.cp_len(cp)
    fits = [n * (num.n_fft + c) + ((n - 1) // 16) * 4 * 5 * num.n_fft // 4 <= 512 * (num.n_fft + c)
            for n in (limit, limit + 1)]
    check(fits == [True, False], f"length limit {limit} at CP code {cp} from the formula")
    for n_sym, reason in ((limit, rx.REASON_OK), (limit + 1, rx.REASON_RANGE)):
        spec = dict(stimulus.PPDU_DEFAULTS, n_ss=4, cp=cp, n_sym=n_sym, mid=16)
        check(stimulus.expected_reason(spec, 0xF, 80) == reason, f"expected reason, {n_sym} symbols")
        ppdu = tx.build(80, 4, 0, cp=cp, n_sym=n_sym, seed=cp, mid=16)
        rng = np.random.default_rng(cp)
        samples, truths, _ = channel.front_end([ppdu], rng, [flat_channel(rng, 4)], [16.0])
        found = rx.receive(samples, 80)
        ok = len(found) == 1 and found[0].reason == reason
        check(ok, f"reason {reason} for {n_sym} symbols at CP code {cp}")
        if ok and reason == rx.REASON_OK:
            errors = int(np.sum((found[0].soft < 0) != ppdu.bits.astype(bool)))
            check(errors == 0 and found[0].info["last"] == truths[0]["last"],
                  f"{n_sym} symbols at CP code {cp}: {errors} bit errors, last sample")

# Doppler channel: autocorrelation of every tap against J0, and the block hold
doppler = 100.0
fading = channel.FadingTaps(np.random.default_rng(8), doppler, 80e6, 16)
step = 80e6 / (40 * doppler)
lags = np.arange(0, 81, 4)
taps = fading.at(np.arange(4000 + lags[-1]) * step) / np.sqrt(fading.power)
power = np.mean(np.abs(taps) ** 2)
corr = np.array([np.mean(taps[lag:lag + 4000] * np.conj(taps[:4000])) for lag in lags]) / power
ideal = j0(2 * np.pi * doppler * lags * step / 80e6)
print(f"Doppler autocorrelation, worst distance to J0: {np.max(np.abs(corr - ideal)):.3f}")
check(abs(power - 1.0) < 0.05, f"Doppler tap power {power:.3f}")
check(np.max(np.abs(corr - ideal)) < 0.05, "Doppler autocorrelation follows J0(2 pi fd tau)")
waveform = tx.build(80, 4, 6, cp=0, n_sym=4, seed=8).waveform
fast = channel.FadingTaps(np.random.default_rng(9), doppler, 80e6, 16)
exact = fast.apply(waveform, 1e6, block=1)
held = fast.apply(waveform, 1e6)
error_db = 10 * np.log10(np.sum(np.abs(held - exact) ** 2) / np.sum(np.abs(exact) ** 2))
print(f"Doppler channel held over {channel.DOPPLER_BLOCK} samples at 80 MHz, {doppler} Hz: {error_db:.1f} dB")
check(error_db < -60.0, "block hold of the Doppler channel negligible")
static = channel.FadingTaps(np.random.default_rng(9), 0.0, 80e6, 16)
check(np.allclose(static.apply(waveform, 0.0), static.apply(waveform, 5e6)), "zero Doppler is static")

# Genie EVM at 40 dB, one stream on one antenna
evms = []
for seed in range(3):
    ppdu = tx.build(80, 1, 3, cp=2, n_sym=10, seed=seed)
    rng = np.random.default_rng(seed)
    taps = np.zeros((4, 4, 1), complex)
    taps[:, :, 0] = np.eye(4)
    samples, truths, _ = channel.front_end([ppdu], rng, [taps], [16.0], snr_db=40.0, dead=(1, 2, 3))
    result = rx.receive(samples, 80, {"ant_mask": 1}, genie=[truths[0]])[0]
    evms.append(10 * np.log10(np.mean(np.abs(result.x - ppdu.points) ** 2)))
print(f"genie EVM at 40 dB, one antenna: {np.round(evms, 2)} dB")
check(all(-41.0 < evm < -38.5 for evm in evms), "genie EVM near -40 dB")

# Acquired and genie receivers agree on a multipath channel with offsets
ppdu = tx.build(80, 2, 4, cp=0, n_sym=4, seed=9)
rng = np.random.default_rng(9)
samples, truths, _ = channel.front_end([ppdu], rng, [channel.rayleigh_taps(rng, 16)], [16.0],
                                       snr_db=40.0, cfo_hz=-400e3, offset_ppm=20.0)
found = rx.receive(samples, 80)
genie = rx.receive(samples, 80, genie=[truths[0]])[0]
check(len(found) == 1 and abs(found[0].t0 - truths[0]["t0"]) <= 2, "acquired T0")
check(len(found) == 1 and abs(found[0].cfo - truths[0]["cfo"]) * 80e6 < 2e3, "acquired CFO")
if found:
    evm_found = 10 * np.log10(np.mean(np.abs(found[0].x - ppdu.points) ** 2))
    evm_genie = 10 * np.log10(np.mean(np.abs(genie.x - ppdu.points) ** 2))
    print(f"multipath EVM acquired {evm_found:.2f} dB, genie {evm_genie:.2f} dB")
    check(abs(evm_found - evm_genie) < 0.5, "acquired EVM close to genie")

# Speed of one 512-point PPDU of 10 symbols, in processor time so that a
# loaded machine does not fail it
start = time.process_time()
ppdu = tx.build(80, 1, 3, cp=0, n_sym=10, seed=3)
rng = np.random.default_rng(3)
samples, truths, _ = channel.front_end([ppdu], rng, [channel.rayleigh_taps(rng, 16)], [16.0])
rx.receive(samples, 80)
elapsed = time.process_time() - start
print(f"one 512-point PPDU of 10 symbols: {elapsed:.2f} s of processor time")
check(elapsed < 5.0, "model speed")

# Stimulus files of one case read back
with tempfile.TemporaryDirectory() as folder:
    case = stimulus.load_case("corner.bad_crc")
    summary, warnings = stimulus.write(case, folder)
    check(not warnings, f"stimulus warnings {warnings}")
    lines = Path(folder, "samples.hex").read_text().split()
    check(len(lines) == summary["cycles"] and all(len(line) == 25 for line in lines), "samples.hex lines")
    valid = np.array([line[0] == "1" for line in lines])
    check(np.array_equal(valid, channel.valid_pattern(len(lines), 2)), "valid pattern")
    ppdus, truths, samples, _, _ = stimulus.generate(case)
    words = [int(line[1:], 16) for line, v in zip(lines, valid) if v][:samples.shape[1]]
    antenna2 = np.array([(w >> 48) & 0xFFFFFF for w in words])
    re = ((antenna2 >> 12) ^ 0x800) - 0x800
    im = ((antenna2 & 0xFFF) ^ 0x800) - 0x800
    check(np.array_equal(re + 1j * im, samples[2]), "sample packing of antenna 2")
    reasons = [int(line.split()[7]) for line in Path(folder, "ppdu.txt").read_text().splitlines()]
    check(reasons == [rx.REASON_CRC, rx.REASON_OK], "expected reasons")

if checks == 0:
    print("ERROR: no checks ran")
    sys.exit(1)
if failures:
    print(f"FAIL model: {failures} of {checks} checks failed")
    sys.exit(1)
print(f"PASS model: {checks} checks")

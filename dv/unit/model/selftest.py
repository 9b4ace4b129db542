"""Self-test of the reference model."""
import sys
import tempfile
import time
from pathlib import Path

import numpy as np

from dv.model import air, channel, rx, stimulus, tx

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
              "ldpc": int(rng.integers(0, 2 ** 15))}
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

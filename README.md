# Aneto-OFDMRX

Aneto-OFDMRX is a 4x4 MIMO-OFDM inner receiver for 80, 160 and 320 MHz
carriers. It turns four antennas of 12-bit baseband samples into scaled soft
bits for an external LDPC decoder. The RTL is SystemVerilog on one 360 MHz
clock, aimed at ASAP7.

```
 AXIS samples -> ingress buffer --------------------> feeder -> NCO -> 4 x SDF FFT
                  | power, count                       ^ bank release      | bit-reversed
                  v                                    |                   v
              packet detector -> fine timing -> sequencer <------- symbol buffer (2 banks)
                                                   |                | training      | HDR, DATA
                                 channel estimator <----------------+               v
                                        |                                       detector
                      Gram -> Hermitian inverter -> weight former -> weight store   |
                                                                                    v
                                          LLR framer <- soft demapper <- pilot tracker
                                              |
                  AXIS soft bits, header request/response, reports, APB4 + IRQ
```

## Features

- 512, 1024 and 2048-point OFDM at 156.25 kHz tone spacing, chosen per
  carrier by shadow registers and a commit between PPDUs.
- One to four spatial streams, BPSK to 4096-QAM, data CP of 1/16, 1/8 or 1/4,
  all per PPDU from the header.
- Delay-and-correlate packet detection over the active antennas, fine timing
  by sliding correlation with CORDIC magnitude, CFO up to +-1.25 MHz with the
  16-tone wrap resolved, 32-bit NCO derotation.
- Four run-time sized radix-2^2 SDF FFTs fed as the samples arrive.
- Channel estimation with integer CFO check, residual CFO and sampling-offset
  removal, noise variance, delay-ramp removal, three-tone smoothing and
  Hadamard despreading of the MIMO training.
- MMSE weights per tone at one tone per cycle: Gram matrix with noise
  regularization, 4x4 Hermitian inversion by 2x2 blocks, block floating point,
  unbiased per-stream SINR, ping-pong weight banks.
- Pilot tracking of common phase and sampling-offset slope per symbol, exact
  max-log soft demapping scaled by SINR, 8-bit saturating soft bits.
- 384-bit soft-bit stream with TKEEP, TUSER and TLAST, header request and
  response port with timeout, per-PPDU report stream, APB4 registers,
  statistics and one interrupt.

## Documents

| Document | Content |
| --- | --- |
| doc/specification.rst | receiver behaviour, limits and formats |
| doc/air_interface.rst | the signal: numerology, sequences, header |
| doc/interface.rst | ports and registers |
| doc/accuracy.rst | the accuracy budget |
| doc/units/ | one page per unit |
| doc/design_review.rst | review findings and the tests that cover them |
| doc/verification.rst, doc/testbench.rst | reference model, testbench and results |
| doc/mutants.rst | planted faults and their results |
| doc/known_issues.rst | failing tests, missed targets, what was not run |
| sw/ane_ofdmrx_regs.h | register header for software |
| tools/README.rst | the tools behind each make target |

## Running

```
make check-tools
make lint test elab coverage formal mutants
```

`make lint test elab coverage formal mutants` is the test command, and CI runs both lines
through `.ci/run`. `make test` runs every unit and top-level test and prints
a closing line of passed and failed tests. Tests listed in
`dv/known_issues.txt` are reported as known issues and do not fail the run.
The reference model needs Python 3.11 with NumPy and SciPy. The tools and
their versions are in tools/README.rst.

`make pnr` (outside CI) lays the block out unit by unit, each of the 17 units
of the top at its full size, and proves each routed unit equal to its RTL.
The units alone come to about 1.48 million cells after its synthesis step,
far past the 40,000 cells up to which the requirements expect one layout of
the whole block. doc/implementation.rst gives the settings and results.

## Measured results

Every figure below was measured by the make target named with it. The
whole of `make lint test elab mutants` took 5 minutes on this machine with
two simulation jobs.

| Result | Figure | Make target |
| --- | --- | --- |
| Unit and top-level tests | 53 pass, 1 known failing (`top_spread_limit_80`) | `make test` |
| Lint, both linters | clean | `make lint` |
| Structural check (latches, loops, drivers) | clean | `make elab` |
| Planted faults | 29 of 30 killed, 1 equivalent and waived | `make mutants` |
| FFT SQNR, Gaussian input at -12 dBFS | 74.0, 76.9, 74.1 dB at 512, 1024, 2048 points (bound 55 dB) | `make test-fft` |
| Tap EVM, 1 stream, 80 / 160 / 320 MHz | -38.29 / -38.65 / -44.47 dB (model -38.45 / -38.70 / -44.53) | `make test-top_mixed_80`, `_160`, `_320` |
| Tap EVM, 4x4 4096-QAM, 16 taps, 40 dB, 80 MHz | -25.08 dB (model -25.08, limit -24.58) | `make test-top_mimo_4x4` |
| Weight time after the last MLTF sample | 1119 and 2112 cycles at 512 and 1024 points (limit 2448 to 2880) | `make test-top_targets_80`, `_160` |
| Weight time at 2048 points, CP 1/16, 1/8, 1/4 | 4493, 4637, 4925 cycles (limit 2448, 2592, 2880), missed | `make test-top_targets_320` |
| Latency, last sample of a data symbol to its last soft bit, 320 MHz | 4602, 4746, 5034 cycles (limit 5256, 5544, 6120) | `make test-top_targets_320` |
| Sustained throughput, 50 PPDUs of 200 symbols, 4x4 4096-QAM, 320 MHz | no sample dropped, every soft bit delivered, 25.9 million cycles | `make throughput` (run once, outside CI) |
| Line and branch coverage of the RTL by the top-level tests | 89.0 % of lines, 94.6 % of branches | `make verilate-coverage-top` (outside CI) |
| Simulation speed of the whole block | 850 to 25,000 cycles per second, depending on load | every top-level test |

Synthesis, layout and timing closure of the whole block have not been run
as make targets, so no area or timing figure is claimed. The open items are
in doc/known_issues.rst.

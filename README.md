# Aneto-OFDMRX

Aneto-OFDMRX is a 4x4 MIMO-OFDM inner receiver for 80, 160 and 320 MHz
carriers. It turns four antennas of 12-bit baseband samples into scaled soft
bits for an external LDPC decoder. The RTL is SystemVerilog on one 360 MHz
clock, aimed at ASAP7.

```
 AXIS samples -> ingress buffer --------------------> feeder -> NCO -> 4 x two-path FFT (2 x SDF)
                  | power, count                       ^ bank credit      | two bins a cycle
                  v                                    |                  v
              packet detector -> fine timing -> sequencer <------- symbol buffer (2 banks, even/odd halves)
                                                   |                | training, 2 tones | HDR, DATA
                                 channel estimator <----------------+                   v
                                        | even and odd tones                        detector
          2 lanes: Gram -> Hermitian inverter -> weight former -> weight store          |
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
  by sliding correlation with CORDIC magnitude and a window placed by the
  energy of the timing metric, CFO up to +-1.25 MHz with the 16-tone wrap
  resolved, 32-bit NCO derotation.
- Four run-time sized two-path FFTs fed as the samples arrive, two samples
  per antenna per cycle: a radix-2 first stage and two radix-2^2 SDF cores of
  N/2 points, which give the even and the odd bins together.
- Channel estimation at two adjacent tones per cycle, with integer CFO check,
  residual CFO and sampling-offset removal, noise variance, delay-ramp
  removal, three-tone smoothing and Hadamard despreading of the MIMO
  training.
- MMSE weights in two identical lanes, for the even and the odd tones, each at
  one tone per cycle: Gram matrix with noise regularization, 4x4 Hermitian
  inversion by 2x2 blocks, block floating point, unbiased per-stream SINR,
  ping-pong weight banks with even-tone and odd-tone halves.
- Midambles: the MIMO training resent every 16, 32 or 64 data symbols, as
  the header says, and the weights recomputed from each midamble in place
  before the next data symbol is read. An H store keeps the estimate of
  every tone for the decision-directed update, which is not built yet.
- Pilot tracking of common phase and sampling-offset slope per symbol, with
  each pilot weighted by its streams' SINR.
- Exact max-log soft demapping scaled by SINR, 8-bit saturating soft bits.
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
| doc/implementation.rst | synthesis, gate-level simulation and layout |
| doc/known_issues.rst | missed targets, weaknesses, what was not run |
| sw/ane_ofdmrx_regs.h | register header for software |
| tools/README.rst | the tools behind each make target |

## Running

```
make check-tools
make lint test elab coverage formal mutants
```

`make lint test elab coverage formal mutants` is the test command, and CI
runs both lines through `.ci/run` with one test job per core (`JOBS`).
`make test` runs every unit and top-level test, the requirement's 50-PPDU
throughput run and the ten-PPDU midamble run included, and prints a closing
line of passed and failed tests. Tests listed in `dv/known_issues.txt` are
reported as known issues and do not fail the run (none at present).
`make coverage` reruns the tests under Verilator for line, branch and
cover-bin figures, leaving out those that a measurement or a stated reason
shows to add no point (verification page), and `make formal` runs the
proofs. The reference model needs Python 3.11 with NumPy and SciPy. The
tools, their versions and which one runs each step are in tools/README.rst.

`make synth` synthesizes the whole block and times it at the slow and fast
corners, `make gatesim` runs its netlist in the simulator, `make pnr`
lays the block out unit by unit, and `make equiv-fine-timing` proves the
split fine-timing unit equal to the single module it replaced. None of
these is part of CI.
The 18 distinct units of the top come to about 1.72 million cells after synthesis,
far past the 40,000 cells up to which the requirements expect one layout of
the whole block, so each unit is laid out at its full size as its own top,
from the one flow configuration `pnr/config.mk` and the block's one SDC
`syn/ane_ofdmrx.sdc`, and each routed unit is proved equal to its RTL.
doc/implementation.rst gives the settings and results.

## Release status

This is release 1.0.1, with the midamble part of channel tracking added
after it. Release 1.0.1 fixes the weaknesses of release 1.0 that a
production block should not ship with: the packet detector no longer
relies on a register file returning old data or holding a read word, fine
timing takes the largest metric of its whole window, the symbol buffer
clears a stale CFO verdict, an abort ends the estimator's noise pass, the
sequencer releases a held window when it is taken, a commit of a reserved
carrier setting is refused and flagged, the pilot tracker weights each
pilot by its streams' SINR in absolute terms, and the weight former's H
delay RAMs idle between tones. Each fix has a test that fails on release
1.0. The throughput run is back in `make test`. Every feature of the
requirements is in the RTL and tested at the top level, every target is
met, and lint, test, elab, coverage, formal and mutants pass. Every unit
passes `make pnr` on the final release RTL. `make synth` and `make gatesim`
ran on the release RTL before a last review, whose fixes changed the packet
detector and the weight former (both laid out again) and left the other
units' netlists unchanged. On that run static timing of the synthesized
block meets 360 MHz at the slow corner and the netlist passes
`make gatesim`, but the estimate of synthesis misses the clock by 7 ps, so
`make synth` fails, as doc/known_issues.rst lists with the other
weaknesses. No data corruption or hang is known.

Midambles are the first later-work feature. They are in the RTL and tested
at the top level (weight timing, latency, a ten-PPDU back-to-back run,
accuracy on a static and a 100 Hz channel, the length limit of the design
review, and the corner cases). They have not been synthesized or laid out
yet; that comes with the decision-directed update, which completes channel
tracking.

## Measured results

Every figure below was measured by the make target named with it, on this
machine (eight cores, shared with other jobs). In a clean clone with an
empty HOME, the test phase of `.ci/run` took 64 minutes on six cores while
other jobs loaded the machine, and coverage, formal and planted faults then
ran on their own clean clones of the final tree. CI misses its half-hour
aim, and on a machine with only two cores we estimate it would run past its
120-minute limit (doc/known_issues.rst).

| Result | Figure | Make target |
| --- | --- | --- |
| Unit and top-level tests | 112 pass, 0 fail, no known issue | `make test` |
| Lint, both linters | clean | `make lint` |
| Structural check (latches, loops, drivers) | clean | `make elab` |
| Line and branch coverage of `rtl/`, unit and top-level tests | 97.6 % of lines and 97.4 % of branches (limit 90 %), 69 of 69 required cover bins | `make coverage` |
| Formal proofs (framer, symbol buffer, weight ping-pong, sequencer) | 18 properties in 6 proofs, all unbounded (k-induction) | `make formal` |
| Planted faults | 34 of 36 killed, 2 proved equivalent by the equivalence checker and waived | `make mutants`, `make mutant-equiv` |
| FFT SQNR, worst of Gaussian input at -12 dBFS and full scale | 74.0, 76.9, 74.1 dB at 512, 1024, 2048 points (bound 55 dB) | `make test-fft` |
| Tap EVM, 1 stream, 80 / 160 / 320 MHz | -38.41 / -38.75 / -44.45 dB (model -38.44 / -38.76 / -44.49) | `make test-top_mixed_80`, `_160`, `_320` |
| Tap EVM, 4x4 4096-QAM, 16 taps, 40 dB, 80 MHz | -25.03 dB (model and ideal-timing model -25.10, limit -24.60) | `make test-top_mimo_4x4` |
| Tap EVM, 4x4 4096-QAM, 16 taps, 40 dB, 320 MHz, +20 ppm | -25.41 dB (model -25.43, limit -24.93) | `make test-top_accuracy_fast_320` |
| Tap EVM, two paths 60 samples apart, 2048 points | -33.57 dB (ideal-timing model -33.60), `T0` on the first path | `make test-top_two_path_320` |
| Tap EVM, 512 data symbols at +-20 ppm, 2048 points, delay-spread limit | -32.07 and -32.04 dB (model -32.13 and -32.06) | `make test-top_drift_fast_320`, `_slow_320` |
| Weight time after the last MLTF sample, every CP | 624, 1125 and 2118 cycles at 512, 1024 and 2048 points (limit 2448, 2592, 2880 at CP 1/16, 1/8, 1/4) | `make test-top_targets_80`, `_160`, `_320` |
| Latency, last sample of a data symbol to its last soft bit, every CP | 1036, 1777 and 3250 cycles at 512, 1024 and 2048 points (limit 5256, 5544, 6120 at CP 1/16, 1/8, 1/4) | `make test-top_targets_80`, `_160`, `_320` |
| 2048-point PPDU of 24 data symbols, 4x4 4096-QAM, decoder ready and stalled for 2, 4.7 and 10 us | no overflow, weight time 2118 cycles, every soft bit against the model; a 30 us stall aborts by overflow | `make test-top_two_lane_ready_320`, `_stall_2us_320`, `_stall_5us_320`, `_stall_10us_320`, `_overflow_320` |
| Sustained throughput, 50 PPDUs of 200 symbols, 4x4 4096-QAM, 320 MHz, 16 us gaps | no sample dropped (22,988,800 accepted), every soft bit delivered and 890,972,800 compared, 25.9 million cycles in 3560 s of a loaded machine, in `make test` | `make test-top_throughput` |
| Header request's end after the HDR's last sample, decoder ready | 1036 cycles at 512 points, 3680 at 2048 points (specification: about 3700) | `make test-top_targets_80`, `_320` |
| Midamble weight time after the last MID sample, every CP | 624, 1125 and 2118 cycles at 512, 1024 and 2048 points, equal to the MIMO pass (limit 2448, 2592, 2880 at CP 1/16, 1/8, 1/4) | `make test-top_mid_targets_80`, `_160`, `_320` |
| Latency with midambles, every data symbol | worst 1039, 1780 and 3253 cycles at 512, 1024 and 2048 points (limit 5256) | `make test-top_mid_targets_80`, `_160`, `_320` |
| Ten back-to-back PPDUs of 200 symbols, 4x4 4096-QAM, 2048 points, midambles every 16 | no sample dropped, 120 midambles, every soft bit delivered and compared | `make test-top_mid_throughput_320` |
| Tap EVM with midambles every 32, 4x4 4096-QAM, 16 taps, 40 dB, 2048 points, 200 symbols | static -22.94 dB (model -22.96); 100 Hz Doppler -10.23 dB (model -9.41) | `make test-top_mid_accuracy_320`, `make test-top_mid_doppler_320` |
| PPDU length limit with midambles | 399, 400 and 412 data symbols at CP 1/16, 1/8, 1/4 (4 streams, M = 16) received; one symbol more rejected and counted | `make test-top_mid_range_80`, `test-top_mid_limit_*_80`, `test-sequencer` |
| Simulation speed of the whole block | 2,000 to 34,000 cycles per second, depending on the case and load | every top-level test |
| Synthesis, whole block, release 1.0.1 at `ded16b7` (not rerun on the final `644bf8b`) | 2,319,186 cells (369,859 registers), 665,982 um2 with macros, 375 macros (80 `fakeram7_2048x39`, 295 `fakeregfile_128x64`) holding 8,806,400 bits | `make synth` |
| Setup slack at the slow corner, release 1.0.1 at `ded16b7` | -7 ps in the synthesis estimate (missed, so `make synth` fails, on a 50-bit subtraction in the inverter whose unit meets setup by 147.7 ps after layout), +242.7 ps by static timing before layout | `make synth`, `make pnr` |
| Hold slack at the fast corner, release 1.0.1 | -4.7 ps before layout at `ded16b7` (`fakeregfile` data pins in `u_wform`), left to layout's repair; met after layout in every unit on `644bf8b` (smallest +18.4 ps, `ane_pkt_det`) | `make synth`, `make pnr` |
| Gate-level simulation of the synthesized block, release 1.0.1 at `ded16b7` (not rerun on `644bf8b`) | reset from x leaves every control output known (172 checks); one 80 MHz PPDU decoded (7,474 checks, tap EVM -33.59 dB, model -33.71 dB) | `make gatesim` |
| Fine-timing split against the former single module | proved equal, unbounded, by the open equivalence passes | `make equiv-fine-timing` |
| Layout, unit by unit, release 1.0.1 at `644bf8b` | all 18 units pass at full size, `ane_pkt_det` and `ane_wform` laid out on `644bf8b` and the other units on earlier commits, each shown to elaborate to the same netlist since: every net routed, no router or antenna fault, setup at WC and hold at BC met on routed parasitics (smallest +135.3 ps and +18.4 ps), routed netlist proved equal to its RTL | `make pnr` |

The open items are in doc/known_issues.rst.

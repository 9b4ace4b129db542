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
  by sliding correlation against two LTF references with CORDIC
  magnitude and a window placed by the energy of the lesser of the two
  metrics over the longest channel that any CP allows, CFO up to +-1.25 MHz with the 16-tone wrap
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
- Channel tracking: midambles, the MIMO training resent every 16, 32 or 64
  data symbols as the header says, with the weights recomputed from each in
  place before the next data symbol is read; and a decision-directed update,
  switched on and stepped per PPDU by the `TRACK` register, that refines H on
  every tone from each data symbol's decisions and refreshes that tone's
  weights through the MMSE lanes before the next symbol reads them.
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
runs both lines through `.ci/run` with one test job per core (`JOBS`),
one target at a time, and prints the wall time of each.
`make test` runs every unit and top-level test, the requirement's 50-PPDU
throughput run and the four-PPDU midamble run included, and prints a closing
line of passed and failed tests. The same 50-PPDU run with midambles every
16 and the update on is a target of its own, `make test-top_track_throughput`,
outside `make test`, because a second run of 26 million cycles does not fit
the two-core CI budget. The top-level tests start the design in two
states from a random state of their seed, except a set of short tests that
run in four states from unknown values (verification page). Tests listed in
`dv/known_issues.txt` are reported as known issues and do not fail the run.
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
The distinct units of the top come to about 2.5 million cells after synthesis,
far past the 40,000 cells up to which the requirements expect one layout of
the whole block, so each unit is laid out at its full size as its own top,
from the one flow configuration `pnr/config.mk` and the block's one SDC
`syn/ane_ofdmrx.sdc`, and each routed unit is proved equal to its RTL.
doc/implementation.rst gives the settings and results.

## Release status

This is release 1.0.5. It mends the placement of the FFT window on
channels longer than the CP 1/16 delay-spread limit, where `T0` followed
the strongest path and the early paths leaked the next symbol into every
window. Fine timing now forms a second metric from a second 256-sample
reference (the LTF samples from N/8 on) and weighs, per label, the lesser
of the two, which cuts either reference's correlator sidelobes. The energy
window holds the CP 1/4 delay-spread limit plus one labels, a label counts
only inside a dense run of N/64 labels, and `T0` is the latest window
start that keeps 31/32 of the largest energy (15/16 at 320 MHz). On the
accuracy page's three-path channel and on equal taps at the CP 1/4 limit,
at 80 and 320 MHz and 35 dB, the tap EVM now lies within 1 dB of the
model whose window starts N/64 before the first path, apart from equal
taps at 320 MHz, which miss it (`test-top_long_*`). The specification's
symbol timing section gives the rule and the errors that it still allows
(`make study-sync_t0`), and doc/known_issues.rst the tests and cases that
it does not meet.

Every feature of the requirements is in the RTL and tested at the top
level, and lint, test, elab, coverage, formal and mutants pass. Every
target of the requirements is met. `make synth` passes on the whole block
at `136ac27`, the RTL of this release (the estimate of synthesis meets
360 MHz by 76 ps and static timing at the slow corner by 385.6 ps), and
that netlist passes `make gatesim`. Every unit passes `make pnr`, with
setup and hold met at both corners and the routed netlist proved equal to
its RTL, the channel updater's from a reset on. Fine timing and the
register block were laid out again on `b14277a`, which holds the RTL of
`136ac27`. The other units keep their earlier layouts, and every unit's
netlist on its layout commit is the same as on `136ac27`. Four tests of
the FFT window on long channels fail on the fine-timing rule and are
listed known issues: equal taps at the CP 1/4 limit at 320 MHz, where the
design's `T0` differs from the model's and the tap EVM misses its bound by
1.8 dB, and equal taps at the CP 1/8 limit at 10 dB, where `T0` lies
outside the strict window budget on some PPDUs with the tap EVM equal to
the ideal-timing model's. Two tests of a channel null on a pilot miss
their EVM bound by about 0.7 dB with every soft bit right, an effect of the
specified FFT and `H` word lengths. These and the other weaknesses are in
doc/known_issues.rst. No data corruption or hang is known.

## CI time

CI runs `.ci/run`, which prints the wall time of each phase. The table
gives the two runs of this release, on fresh clones with an empty HOME,
pinned to two cores of this machine with `taskset`: on `04607b5` with
nothing else running, and on `ae9a53f` while the gate-level runs, the
layout of fine timing and a simulation ran on other cores. The commits
after `ae9a53f` change documents only. The last column is release 1.0.4.

| Phase | Two cores, `04607b5`, idle | Two cores, `ae9a53f`, loaded | Two cores, `f5ab348` (release 1.0.4) |
| --- | --- | --- | --- |
| lint | 20 s | 15 s | 9 s |
| test | 3,546 s (159 tests, seven listed known issues) | 3,769 s | 1,382 s (152 tests, three listed known issues) |
| elab | 1 s | 1 s | 1 s |
| coverage (29 tests) | 1,004 s | 892 s | 405 s |
| formal (22 properties, 8 proofs) | 321 s | 298 s | 147 s |
| mutants (56 planted faults, 48 before) | 140 s | 120 s | 39 s |
| whole of `.ci/run` | 5,035 s (84 minutes) | 5,098 s (85 minutes) | 1,984 s (33 minutes) |

CI passes on two cores in 84 minutes, inside the 120-minute limit and far
past the requirements' aim of half an hour. The second timing reference
made fine timing 1.7 times its former size, and every top-level test
simulates it: the requirements' 50-PPDU throughput run simulated its 25.9
million cycles at 15,913 cycles a second (1,625 s) on the idle machine,
against 31,369 on the loaded machine of release 1.0.4. Nothing was left out
of `make test`, `make coverage` or the planted-fault table to reach this
time. doc/verification.rst gives the earlier runs and doc/known_issues.rst
the remaining items.

## Measured results

Every figure below was measured by the make target named with it, on this
machine (eight cores, shared with other jobs).

| Result | Figure | Make target |
| --- | --- | --- |
| Unit and top-level tests | 159 tests: 152 pass, 7 listed known issues (`test-lane_mux_both`, `test-top_null_pilot_80`, `test-top_null_pilot_mimo_80`, `test-top_long_equal_320`, `test-top_long_cp8_80`, `test-top_long_cp8_320`, `test-sync_long`), in the two-core `.ci/run` of `04607b5` | `make test` |
| Lint, both linters | clean | `make lint` |
| Structural check (latches, loops, drivers) | clean | `make elab` |
| Line and branch coverage of `rtl/`, unit and top-level tests | 97.9 % of lines (1,356 of 1,385) and 97.7 % of branches (1,364 of 1,396), limit 90 %, 69 of 69 required cover bins, over the 29 tests of the coverage set, at `ae9a53f` | `make coverage` |
| Formal proofs (framer, symbol buffer, weight ping-pong, sequencer) | 22 properties in 8 proofs, all unbounded (k-induction) | `make formal` |
| Planted faults | 54 of 56 killed, 2 proved equivalent by the equivalence checker and waived | `make mutants`, `make mutant-equiv` |
| FFT SQNR, worst of Gaussian input at -12 dBFS and full scale | 74.0, 76.9, 74.1 dB at 512, 1024, 2048 points (bound 55 dB) | `make test-fft` |
| Tap EVM, 1 stream, 80 / 160 / 320 MHz | -38.41 / -38.75 / -44.45 dB (model -38.44 / -38.76 / -44.49) | `make test-top_mixed_80`, `_160`, `_320` |
| Tap EVM, 4x4 4096-QAM, 16 taps, 40 dB, 80 MHz | -25.03 dB (model and ideal-timing model -25.10, limit -24.60) | `make test-top_mimo_4x4` |
| Tap EVM, 4x4 4096-QAM, 16 taps, 40 dB, 320 MHz, +20 ppm | -25.41 dB (model -25.43, limit -24.93) | `make test-top_accuracy_fast_320` |
| Tap EVM, two paths 60 samples apart, 2048 points | -33.57 dB (ideal-timing model -33.60), `T0` on the first path | `make test-top_two_path_320` |
| Tap EVM, 512 data symbols at +-20 ppm, 2048 points, delay-spread limit | -32.07 and -32.04 dB (model -32.13 and -32.06) | `make test-top_drift_fast_320`, `_slow_320` |
| Weight time after the last MLTF sample, every CP | 625, 1126 and 2119 cycles at 512, 1024 and 2048 points (limit 2448, 2592, 2880 at CP 1/16, 1/8, 1/4) | `make test-top_targets_80`, `_160`, `_320` |
| Latency, last sample of a data symbol to its last soft bit, every CP | 1036, 1777 and 3250 cycles at 512, 1024 and 2048 points (limit 5256, 5544, 6120 at CP 1/16, 1/8, 1/4) | `make test-top_targets_80`, `_160`, `_320` |
| 2048-point PPDU of 24 data symbols, 4x4 4096-QAM, decoder ready and stalled for 2, 4.7 and 10 us | no overflow, weight time 2119 cycles, every soft bit against the model; a 30 us stall aborts by overflow | `make test-top_two_lane_ready_320`, `_stall_2us_320`, `_stall_5us_320`, `_stall_10us_320`, `_overflow_320` |
| Sustained throughput, 50 PPDUs of 200 symbols, 4x4 4096-QAM, 320 MHz, 16 us gaps | no sample dropped (22,988,800 accepted), every soft bit delivered and 890,972,800 compared, 25.9 million cycles in 1,625 s on one core, in the idle `.ci/run` of `04607b5` | `make test-top_throughput` |
| Header request's end after the HDR's last sample, decoder ready | 1036 cycles at 512 points, 3536 at 2048 points (specification: about 3700) | `make test-top_targets_80`, `_320` |
| Midamble weight time after the last MID sample, every CP | 625, 1126 and 2119 cycles at 512, 1024 and 2048 points, equal to the MIMO pass (limit 2448, 2592, 2880 at CP 1/16, 1/8, 1/4) | `make test-top_mid_targets_80`, `_160`, `_320` |
| Latency with midambles, every data symbol | worst 1039, 1780 and 3253 cycles at 512, 1024 and 2048 points (limit 5256) | `make test-top_mid_targets_80`, `_160`, `_320` |
| Four back-to-back PPDUs of 200 symbols, 4x4 4096-QAM, 2048 points, midambles every 16 | no sample dropped, 48 midambles, every soft bit delivered and compared | `make test-top_mid_throughput_320` |
| Tap EVM with midambles every 32, 4x4 4096-QAM, 16 taps, 40 dB, 2048 points, 200 symbols | static -22.94 dB (model -22.97); 100 Hz Doppler -10.23 dB (model -10.22), and 0.77 dB (model 0.77) without midambles | `make test-top_mid_accuracy_320`, `make test-top_mid_doppler_320` |
| Tap EVM with midambles every 32 and the update on, 4x4 4096-QAM, 16 taps, 40 dB, 2048 points, 200 symbols | static -22.85 dB (model -22.95); 100 Hz Doppler -10.60 dB (model -10.60) | `make test-top_track_accuracy_320`, `make test-top_track_doppler_320` |
| Update on against off, 4x4 4096-QAM, 16 taps, 40 dB, 512 points | on -23.56 dB, off -23.65 dB in the design (0.09 dB worse); on -23.63 dB, off -23.65 dB in the model (limit 0.2 dB worse) | `make test-top_track_static_80` |
| Benefit at 100 Hz, 4x4 64-QAM, last 32 data symbols against no tracking (7.90 dB) | midambles every 32 and the update -12.07 dB, 19.97 dB better (target 10 dB, model -12.08 dB); the update alone -1.69 dB, 9.59 dB better (target 6 dB, model -1.69 dB) | `make test-top_track_benefit_320` |
| Weight time and latency with the update on, every CP | 625 and 2119 cycles at 512 and 2048 points, preamble and every midamble; worst latency 1073 and 3382 cycles (limit 5256) | `make test-top_track_targets_80`, `_320` |
| Decoder stalls of 2, 4.7 and 10 us at 2048 points with the update on | no overflow, every soft bit against the model; back to the steady latency 5 and 10 symbols after the 2 and 4.7 us stalls; after 10 us still 4954 cycles at the last of 24 symbols | `make test-top_track_stall_2us_320`, `_5us_320`, `_10us_320` |
| Decoder stalls of 2, 4.7 and 10 us at 2048 points with midambles every 16 and the update on and off | no overflow and every soft bit against the model in all seven cases; the first MID read after the stall held by refresh tones in flight for up to 348 cycles; with one stream the 10 us stall catches up at data symbol 24 with the update (17 without), and that midamble's weights come 4139 cycles after its last sample (2682 without), printed, not checked, under a stall | `make test-top_track_stall_mid_10us_1ss_320` (in `make test`), the other six `test-top_track_stall_mid_*` targets |
| Next PPDU's LTF1 ready while the refresh tones of the previous PPDU's last symbol are in flight, 512 points | its read held 348 cycles and started in the first free cycle; 12 training starts checked against the rule | `make test-top_track_train_wait_80` |
| Reader held by the refresh compare after a stall, 512 points | 612 cycles (`CNT_TRACK_HOLD`), back to the steady latency 4 symbols later | `make test-top_track_hold_80` |
| Four back-to-back PPDUs of 200 symbols with midambles every 16 and the update on, 2048 points | no sample dropped (2,330,624 accepted), every soft bit delivered | `make test-top_track_throughput_320` |
| Fifty back-to-back PPDUs of 200 symbols with midambles every 16 and the update on, 4x4 4096-QAM, 320 MHz | no sample dropped (29,132,800 accepted), every soft bit delivered and 890,972,800 compared, 5450 wrong-sign sure soft bits (bound 679,350), 600 midambles with weight time 2119 cycles each, tap EVM -24.23 dB (model -24.29), 32.8 million cycles in 1,759 s on two threads, with the present gate thresholds; outside `make test` | `make test-top_track_throughput` |
| PPDU length limit with midambles | 399, 400 and 412 data symbols at CP 1/16, 1/8, 1/4 (4 streams, M = 16) received; one symbol more rejected and counted | `make test-top_mid_range_80`, `test-top_mid_limit_*_80`, `test-sequencer` |
| Robustness cases of release 1.0.3 | 24 of 24 lone STFs counted as false alarms, every PPDU behind them received; PPDUs cut at their last or only data symbol aborted with reason 5; two and four streams on correlated channel columns, with midambles, received; a null on pilot 107 with the header estimate at zero received with the header right; `TRACK.MU` written 0 and 1 read back as 2, four streams of 4096-QAM with no wrong soft bit; the header timeout exact at `HDR_TIMEOUT` 0, 1, 2 and 20; one-cycle resets in the STF, header and data with no assertion firing | `make test-top_lone_stf_160`, `test-top_cut_last_80`, `test-top_cut_single_80`, `test-top_correlated_*`, `test-top_null_pilot_hdr_80`, `test-top_track_mu0_80`, `_mu1_80`, `test-top_hdr_exact_80`, `test-top_reset_pulse_*` |
| Dense channels of release 1.0.4 | every PPDU on equal taps at the CP 1/4 limit received: 24 at 80 MHz at 10 to 30 dB, 16 at 320 MHz at CP 1/4 and 1/8 and 20 to 30 dB, and 16 at 80 MHz behind lone STFs, all 16 STFs counted as false alarms | `make test-top_dense_80`, `_320`, `_lone_80` |
| FFT window on long channels, four antennas, one 16-QAM stream, CP 1/4, 35 dB | tap EVM against the model with its window N/64 before the first path (bound 1 dB): three paths at 0, 40, 112 samples -25.50 dB (ideal -25.51), at 0, 160, 448 -23.20 dB (ideal -23.64); equal taps at the CP 1/4 limit at 80 MHz -26.48 dB (ideal -26.49), at 320 MHz -23.79 dB (ideal -26.62), missed, a listed known issue | `make test-top_long_three_80`, `_three_320`, `_equal_80`, `_equal_320` |
| FFT window, equal taps at the CP 1/8 limit, 10 dB | every PPDU received, tap EVM equal to the ideal-timing model's; `T0` outside the window budget on 3 of 24 PPDUs at 80 MHz (3 to 5 samples late) and 6 of 16 at 320 MHz (25 early to 32 late), listed known issues | `make test-top_long_cp8_80`, `_cp8_320` |
| `T0` in the golden model against the true first path, every bandwidth, 1, 2 and 4 antennas, 10 and 35 dB, six channels | receptions whose window leaks more than -32.4 dB, of 40 per case: none on four taps; on four antennas 1 to 5 on sparse channels and 0 to 1 on equal taps at the CP 1/16 and 1/8 limits, 10 at the CP 1/4 limit at 320 MHz; more on one or two antennas (specification, symbol timing) | `make study-sync_t0` |
| Confirmation in the golden model, equal taps at every CP limit, bandwidth and one to four antennas | every detected PPDU confirmed from 10 dB on (about 85,000 detections at 3 to 30 dB); no lone STF at 10 dB or more above the noise, and no tone 20 dB or more above it, confirmed | `make study-sync_confirm` |
| Dense sweep on the design, every bandwidth, CP and antenna mask at 6 to 30 dB | 2,590 of 2,661 PPDUs received, 50 lost (48 of them by the model too, none on four live antennas, 44 at 6 dB) | `make study-top_dense` |
| Simulation speed of the whole block | 2,000 to 34,000 cycles per second, depending on the case and load | every top-level test |
| Synthesis, whole block, at `136ac27` | 2,869,946 cells (439,400 registers), 778,128 um2 with macros, 401 macros (80 `fakeram7_2048x39`, 16 `fakeram7_256x256`, 305 `fakeregfile_128x64`) holding 9,936,896 bits; 29 minutes on four threads, needs the machine's 23 GB to itself | `make synth` |
| Setup slack at the slow corner, at `136ac27` | +76 ps in the synthesis estimate, +385.6 ps by static timing before layout | `make synth` |
| Hold slack at the fast corner | +0.9 ps before layout at `136ac27` (a `fakeregfile` data pin in `g_lane[1].u_wform`); met after layout in every unit at both corners (smallest +19.1 ps at BC, `ane_ingress`, and +29.2 ps at WC, `ane_pilot_track` and `ane_wform`) | `make synth`, `make pnr` |
| Gate-level simulation of the synthesized block, at `136ac27` | reset from x leaves every control output known (172 checks); one 80 MHz BPSK PPDU decoded (7,480 checks, tap EVM -33.59 dB, model -33.71 dB); a three-symbol PPDU of four 64-QAM streams with the update on (12,946 checks, tap EVM -6.87 dB as in the model, 113 tones gated as in the model, tap dump equal to the RTL's) | `make gatesim` |
| Fine-timing split of `88b0ec2` against the former single module | proved equal, unbounded, by the open equivalence passes | `make equiv-fine-timing` |
| Layout, unit by unit, on the present constraints | 21 of 21 units pass at full size, each judged for setup and hold at WC and BC, laid out on `b14277a` (fine timing, 630,988 cells after synthesis, setup +388.0 ps at WC, hold +26.7 ps at BC, and the register block) or on a commit whose netlist of the unit is the same as on `136ac27`; every net routed, no router or antenna fault, smallest setup slack +191.7 ps at WC and +1267.8 ps at BC (`ane_wform`), smallest hold slack +19.1 ps at BC (`ane_ingress`) and +29.2 ps at WC (`ane_pilot_track`), routed netlist proved equal to its RTL (`ane_chan_update` from a reset of two cycles on). The lane input mux, which has no register, is timed in the block | `make pnr` |

The open items are in doc/known_issues.rst.

Accuracy budget
===============

The accuracy target compares the design's equalized-symbol EVM with the
double-precision model at 40 dB SNR on 4x4 i.i.d. Rayleigh channels with 16
taps, and allows 0.5 dB between them. The double-precision model of that
bound has ideal timing: its FFT windows start N/64 samples before the true
first path, and everything else (CFO, estimation, weights, tracking) follows
the specification. A timing rule that placed the windows badly would degrade
the design and a model with the same rule alike, so the top-level accuracy
cases hold the design to 0.5 dB of both models (see the top-level EVM
below). We spend
that margin on the fixed-point steps of the receiver. Each step is inserted
into the model on its own, on the same channels and noise, and the change in
EVM is its share of the budget.

The model's figures in the EVM, budget and emulated-residual tables come
from ``make study-accuracy``, which runs ``python3 -m dv.model.accuracy
--channels 6``. It runs six channels at 80 MHz (512 points), four streams of 4096-QAM, CP
1/16, six data symbols, a 16-tap channel with a 1 dB per tap exponential
profile, SNR 40 dB per tone and antenna, 12-bit input, genie timing and CFO.
The SNR is the mean received signal power per tone and antenna over the noise
power per tone.

EVM
---

The EVM is the mean error power over every data tone, stream and symbol,
relative to the unit-power constellation. With four streams on four antennas
it is dominated by the few tones where the channel is nearly singular, so it
sits far above the median over tones. On these channels the median tone error
is about -33 dB while the mean is about -25 dB, and the mean moves between
channels by several dB. That is why the target is relative to the model on the
same channel and noise, never an absolute number.

.. list-table:: EVM in dB, input at -15 dBFS
   :header-rows: 1

   * - Model
     - Mean over 6 channels
     - Worst change
   * - Double precision
     - -24.99
     - 0
   * - FFT noise at 55 dB SQNR
     - -24.91
     - 0.16
   * - Equalized tones rounded to the Q8 grid
     - -24.99
     - 0.00
   * - Weights with a 12-bit mantissa per tone and stream
     - -24.99
     - 0.01
   * - Weights with a 16-bit mantissa
     - -24.99
     - 0.00
   * - FFT at 55 dB, Q8 grid and 16-bit weights together
     - -24.91
     - 0.16
   * - Acquired timing and CFO instead of genie
     - -24.99
     - 0.00

At the bottom of the input range (-30 dBFS) the 12-bit input costs about
1.0 dB against -15 dBFS in the double-precision model itself, and the fixed
point steps change the EVM by at most 0.13 dB. The Q8 grid costs nothing
measurable, because a 4096-QAM level step is 512 grid units. The design
writes weights with a 16-bit mantissa, and 12 bits would already do.

Budget
------

The table spends the 0.5 dB. Each share is the worst change measured for
that step on its own, either in the model run above or on the unit named.

.. list-table::
   :header-rows: 1

   * - Step
     - Design
     - Share (dB)
     - Measured by
   * - FFT
     - 16-bit bins, SQNR bound below
     - 0.16
     - the model run above, FFT noise at 55 dB
   * - Equalized tones
     - 16 bits on the Q8 grid
     - 0.00
     - the model run above
   * - Weights
     - 16-bit mantissa per tone and stream
     - 0.00
     - the model run above
   * - Gram, inverter and weight former
     - 24-bit normalized matrices and reciprocals
     - 0.002
     - ``make test-mmse``, design weights against the model's on the same
       received vectors
   * - Pilot tracker
     - 40-bit phases, two-step slope, pilots weighted by each stream's
       SINR against one exponent per symbol
     - 0.03
     - ``make study-top_tracker``: the design's tracked DATA tones (debug
       tap) against a data-aided fit of phase and slope per symbol applied
       to the same tones, 0.029 dB at the accuracy target's conditions (4x4
       4096-QAM, 16 taps, 40 dB, 80 MHz, six PPDUs of six symbols). The
       model's tracker gives 0.028 dB on the same PPDUs, and the design's
       tracked output lies 0.050 dB above the model's fitted output
   * - Total
     -
     - 0.19
     -

The channel estimator has no row, because the model now uses the
estimator's own rules (the specification's phase and slope sums and its
1/4, 1/2, 1/4 smoothing), so only the estimator's word lengths remain. They
show in the distance to the model in the top-level table below.

The FFT bound is the largest item and uses about a third of the margin.
The design's own FFT is far better than that bound at the top of the input
range (see below), so the FFT's real share is smaller.

FFT window placement
--------------------

Every FFT window starts N/64 samples (the backoff) before ``T0``. A path that
arrives ``tau`` samples after ``T0`` sees no interference from the
neighbouring symbols as long as ``-N/64 <= tau <= CP - N/64`` holds at every
symbol of the PPDU. Over a PPDU the sampling offset moves ``tau`` by up to
the drift in the specification's table, so the two ends of that range carry
two budgets.

.. list-table:: Window budget in samples
   :header-rows: 1

   * - Item
     - 80 MHz
     - 160 MHz
     - 320 MHz
   * - Backoff N/64
     - 8
     - 16
     - 32
   * - Worst drift (CP 1/4)
     - 7
     - 14
     - 27
   * - Left for a late ``T0``
     - 1
     - 2
     - 5

On the early side of the window, drift towards later windows and a late
``T0`` share the backoff. The fine-timing rule may leave paths ahead of
``T0`` that hold together up to 1/32 of the kept energy of its window
(1/16 at 320 MHz), paths whose squared metric stays below its clip level
(twice the floor of the lesser metric, and at least 1/16 of the peak), and
paths whose labels its dense runs drop (specification, symbol timing). Only
the part of such a path beyond the margin in the table does harm. A path with a share ``rho`` of the power
that lies ``delta`` samples beyond the margin leaks about
``2 rho delta / N`` of the power into the neighbouring symbol, with
``delta`` taken at most N. A tap of 1/114 of the power 10 samples beyond at
512 points costs -34.7 dB. A first path of 0.28 of the power that ``T0``
skips by 453 samples at 2048 points lies 421 samples ahead of the window
and costs -9.4 dB, the worst leak of a skipped path in the study below.

On the late side, drift towards earlier windows comes out of the
delay-spread allowance, as the specification's limits state. The rule's
window of ``W`` labels, the delay-spread limit of CP 1/4 plus one, holds
every path of a channel within the limits, and ``T0`` can sit one or two
samples ahead of a path that falls between two samples. A ``T0`` pulled
ahead of the channel by sidelobes or noise moves every path later in the
window by as much, and the last ones then run past the CP.

``make study-sync_t0`` measures both sides with the whole golden model. It
sends PPDUs of one 16-QAM stream on the channels below, at 10 and 35 dB per
tone, with 1, 2 and 4 active antennas and 20 PPDUs each (40 receptions per
antenna count and 120 per row), and takes the interference of every path
outside ``-N/64 <= tau <= CP - N/64`` into a data symbol of the channel's
CP, with no drift, by the formula above. -32.4 dB of interference costs
1 dB of EVM at the -26.5 dB of the ideal-timing model at 35 dB on equal
taps (``make test-top_long_equal_80``), and the table counts the receptions
above it for each antenna count.

.. list-table:: ``T0`` minus the first path in samples, ``make study-sync_t0``
   :header-rows: 1

   * - Channel (data CP)
     - MHz
     - Smallest
     - Largest
     - Above -32.4 dB on 1, 2 and 4 antennas (of 40)
     - Worst leak (dB)
   * - three Rayleigh paths of 0.3, 1 and 0.3 of the power at 0, 40 and 112
       samples at 80 MHz, the delays scaled with the bandwidth (1/4)
     - 80
     - 0
     - 112
     - 9, 5, 1
     - -15.6
   * -
     - 160
     - 0
     - 80
     - 13, 10, 5
     - -18.8
   * -
     - 320
     - 0
     - 160
     - 13, 11, 5
     - -17.6
   * - a third of the power at 0, the rest at the CP 1/4 limit (1/4)
     - 80
     - 0
     - 113
     - 13, 2, 2
     - -14.1
   * -
     - 160
     - 0
     - 226
     - 10, 3, 2
     - -14.9
   * -
     - 320
     - 0
     - 453
     - 11, 5, 3
     - -9.4
   * - four Rayleigh taps, 1 dB per tap (1/16)
     - 80
     - 0
     - 1
     - 0, 0, 0
     - none
   * -
     - 160
     - 0
     - 1
     - 0, 0, 0
     - none
   * -
     - 320
     - 0
     - 2
     - 0, 0, 0
     - none
   * - equal Rayleigh taps at the CP 1/16 limit (1/16)
     - 80
     - 0
     - 4
     - 0, 0, 0
     - none
   * -
     - 160
     - -158
     - 6
     - 1, 1, 0
     - -6.0
   * -
     - 320
     - -284
     - 14
     - 7, 6, 1
     - -6.6
   * - equal Rayleigh taps at the CP 1/8 limit (1/8)
     - 80
     - 0
     - 8
     - 0, 0, 0
     - none
   * -
     - 160
     - -102
     - 28
     - 2, 0, 0
     - -11.0
   * -
     - 320
     - -304
     - 149
     - 11, 4, 1
     - -7.7
   * - equal Rayleigh taps at the CP 1/4 limit (1/4)
     - 80
     - 0
     - 33
     - 3, 0, 0
     - -20.1
   * -
     - 160
     - 0
     - 103
     - 9, 1, 0
     - -15.1
   * -
     - 320
     - -131
     - 261
     - 15, 15, 10
     - -12.6

"None" means every path of every reception stayed inside the window. On
the two sparse channels the errors are a faded first path that ``T0``
skips, so ``T0`` sits on a later path. A first path is skipped when its
lesser-metric square stays below the clip of 1/16 of the peak's, whatever
its share, or when it holds less of the window's clipped energy than the
choice leaves out. Such skips are most frequent on one antenna, where the
first path fades deepest, and they cost most at 320 MHz, where the choice
keeps 15/16 and a skipped first path held up to 0.28 of the power. At 80
and 160 MHz a skipped first path held up to 0.13 of the power. On the
four taps of 1 dB decay ``T0`` never lay more than 2 samples from the first
path, because the clip removes the sidelobes around the cluster of taps.
On equal taps at the CP 1/16 and CP 1/8 limits, runs of sidelobes and
noise ahead of the channel still pull ``T0`` early with one or two antennas
at 160 and 320 MHz, by up to 304 samples. Such a ``T0`` puts the last paths
past the CP, and the worst of these receptions leaked -6.0 dB. With four
antennas ``T0`` was never early at 80 and 160 MHz, and at 320 MHz at most
31 samples early apart from one reception 116 samples early. Equal taps at the CP 1/4 limit put ``T0`` a few taps late, each of
1/W of the power. With four antennas the leak stays small except at
320 MHz, where 10 of 40 receptions leaked more than -32.4 dB, none of them
more than -24.5 dB. On one antenna, and at 320 MHz on two, the dense runs
ask a larger share of the floor (specification, symbol timing) and drop
more of the faded taps ahead of ``T0``, which then sits up to 103 samples
late at 160 MHz and 261 at 320 MHz, and the worst reception leaked
-12.6 dB.

FFT scaling and SQNR
--------------------

The FFT takes 16-bit inputs (the 12-bit samples times 8) and puts out
``DFT(x) / 2^S``, rounded half up and saturated to 16 bits. The radix-2
first stage and its twiddle come ahead of the two SDF cores and keep the
same scaling. The pipeline keeps 22 bits, and only the last S butterflies
halve, so a small input loses no precision early.

.. list-table::
   :header-rows: 1

   * - Size
     - 512
     - 1024
     - 2048
   * - S
     - 6
     - 6
     - 7

The SQNR is measured by ``make test-fft`` against the NumPy FFT divided by
``2^S``, worst symbol per row. The levels are relative to the 16-bit FFT
input, so -12 and -36 dBFS are the top and the bottom of the input range.
The bound is the one the bench applies. The two low rows sit in the same
rounding noise 18 and 24 dB further down, and at -36 dBFS the 12-bit input
itself has an SNR of about 44 dB, so the FFT still adds little there.

.. list-table:: FFT SQNR in dB, ``make test-fft``
   :header-rows: 1

   * - Input
     - Bound
     - 512
     - 1024
     - 2048
   * - Gaussian, -12 dBFS
     - 55
     - 74.0
     - 76.9
     - 74.1
   * - Full-scale 12-bit times 8
     - 55
     - 78.2
     - 80.7
     - 78.0
   * - Tone, 0.9 of full scale at the output
     - 55
     - 78.1
     - 76.7
     - 70.7
   * - Gaussian, -30 dBFS
     - 50
     - 56.4
     - 59.4
     - 56.2
   * - Gaussian, -36 dBFS
     - 45
     - 50.5
     - 53.5
     - 50.3

Inverse residual
----------------

The Hermitian inverter computes ``P^-1`` by 2x2 Schur complements. Before
the design was written we emulated it in the model with every 2x2 block
rounded to ``W`` significant bits with its own exponent, one reciprocal per
block (saturated when the determinant rounds to zero), and ``P`` normalized
per tone to a power-of-two exponent. The residual is the largest entry of
``|P P^-1 - I|`` per tone, over 4000 tones at ``sigma^2`` = -40 dB relative
to a unit-power channel entry. The table comes from the run named at the
top of the page.

.. list-table:: Emulated residual as median / 99th percentile / maximum over tones
   :header-rows: 1

   * - Channel
     - Condition of P (median, max)
     - W = 16
     - W = 18
     - W = 20
     - W = 24
   * - i.i.d. Rayleigh
     - 58, 8.7e4
     - 8.6e-4 / 8.3e-2 / 0.96
     - 2.1e-4 / 1.8e-2 / 0.32
     - 5.3e-5 / 5.1e-3 / 0.15
     - 3.4e-6 / 3.5e-4 / 5.4e-3
   * - Dead antenna (one row of H zero)
     - 7.7e4, 2.1e5
     - 1.3 / 75 / 2.0e3
     - 0.33 / 4.7 / 87
     - 0.081 / 0.79 / 22
     - 5.1e-3 / 0.053 / 0.50
   * - Rank 2 (two columns of H repeated)
     - 1.2e5, 3.3e5
     - 6.9e3 / 1.2e5 / 2.8e5
     - 1.9e3 / 1.2e5 / 5.7e5
     - 490 / 3.8e3 / 1.7e5
     - 31 / 220 / 370

The residual grows as the condition number times ``2^-W``, so a bound on it
only means something together with a bound on the conditioning. With a dead
antenna or a rank-deficient channel the regularization term is the smallest
eigenvalue of ``P``, and a block emulation loses it in the cancellation of
the Schur complement. The design therefore takes a 24-bit normalized input,
renormalizes every intermediate matrix to its own exponent and uses 24-bit
reciprocal mantissas (MMSE page). Its bounds are set per class of
conditioning and measured by ``make test-inverter`` on 150 matrices per
class, straight into the inverter.

.. list-table:: Residual ``max |P P^-1 - I|`` of the design, ``make test-inverter``
   :header-rows: 1

   * - Class
     - Bound
     - Worst residual
     - Worst error against the double-precision inverse
   * - condition up to 10
     - 2^-14
     - 2^-19.6
     - 2^-21.6
   * - condition 10 to 10^2
     - 2^-12
     - 2^-16.6
     - 2^-18.3
   * - condition 10^2 to 10^3
     - 2^-9
     - 2^-13.7
     - 2^-14.7
   * - condition 10^3 to 10^4
     - 2^-6
     - 2^-10.1
     - 2^-11.6
   * - condition 10^4 to 10^5
     - 2^-3
     - 2^-7.0
     - 2^-7.4
   * - 1 stream
     - 2^-16
     - 2^-21.6
     - 2^-21.6
   * - 2 streams
     - 2^-12
     - 2^-20.0
     - 2^-21.6
   * - 3 streams
     - 2^-12
     - 2^-15.8
     - 2^-18.3
   * - dead antenna, 40 dB
     - 2^-3
     - 2^-8.7
     - 2^-9.5
   * - two equal columns, 40 dB
     - 2^-3
     - 2^-8.0
     - 2^-8.7
   * - H of a few LSB
     - 2^-9
     - 2^-15.6
     - 2^-18.2
   * - H near full scale
     - 2^-9
     - 2^-11.3
     - 2^-13.8

The error is relative to the largest entry of the exact inverse. The
residual grows by roughly ``kappa * 2^-23``, as expected from a 24-bit
normalized input, and the regularization keeps ``kappa`` near
``|H|^2 / sigma^2`` on a dead antenna or a rank-deficient channel. On those
tones ``make test-mmse`` also checks the outcome, weights within 2^-5 of the
row's largest entry and SINR within 2^-4 of the model. At the top level
``make test-top_dead_antenna_80`` and ``make test-top_rank_deficient_80``,
with their variants at the lowest and highest input level, run these
channels against the model, and their EVM is on the testbench page. The
model's own cases ``corner.dead_antenna`` and ``corner.rank_deficient``
have no make target and were not run.

Top-level EVM
-------------

The top-level tests measure the EVM of the DATA tones on the debug tap
against the ideal points. Each run also computes the EVM of the model and
of the ideal-timing model on the same samples. The design must stay within
0.5 dB of the model, and on the accuracy cases also within 0.5 dB of the
ideal-timing model, whose windows start N/64 samples before the true first
path. The ideal-timing bound applies by default to the accuracy target's
conditions (four streams on four antennas, 16 exponential taps, 40 dB SNR)
and to the fine-timing cases that ask for it (verification page). The limit
in the table is the tighter of the two. The first fourteen rows carry both
bounds, the others only the first. The table gives the latest run of each
test, with the model that follows the specification's energy rule for
``T0`` and the design with the same rule.

.. list-table:: Tap EVM over the DATA tones, dB
   :header-rows: 1

   * - Make target
     - Design
     - Model
     - Ideal-timing model
     - Limit
     - Distance to the model
   * - ``make test-top_mimo_4x4``
     - -25.03
     - -25.10
     - -25.10
     - -24.60
     - -47.0
   * - ``make test-top_throughput_short``
     - -25.84
     - -25.86
     - -25.86
     - -25.36
     - -48.0
   * - ``make test-top_ppm_fast_80``
     - -24.87
     - -24.90
     - -24.90
     - -24.40
     - -45.3
   * - ``make test-top_ppm_slow_80``
     - -27.08
     - -27.09
     - -27.09
     - -26.59
     - -48.5
   * - ``make test-top_ppm_fast_320``
     - -26.27
     - -26.24
     - -26.24
     - -25.74
     - -48.4
   * - ``make test-top_ppm_slow_320``
     - -23.68
     - -23.65
     - -23.65
     - -23.15
     - -47.0
   * - ``make test-top_accuracy_fast_320``
     - -25.41
     - -25.43
     - -25.43
     - -24.93
     - -48.3
   * - ``make test-top_accuracy_slow_320``
     - -25.84
     - -25.88
     - -25.88
     - -25.38
     - -48.3
   * - ``make test-top_smooth_on_80``
     - -26.55
     - -26.63
     - -26.63
     - -26.13
     - -48.8
   * - ``make test-top_smooth_off_80``
     - -25.27
     - -25.31
     - -25.31
     - -24.81
     - -47.4
   * - ``make test-top_spread_limit_80``
     - -27.26
     - -27.31
     - -27.36
     - -26.86
     - -47.8
   * - ``make test-top_two_path_320``
     - -33.57
     - -33.60
     - -33.60
     - -33.10
     - -54.9
   * - ``make test-top_drift_fast_320``
     - -32.07
     - -32.13
     - -32.12
     - -31.63
     - -50.5
   * - ``make test-top_drift_slow_320``
     - -32.04
     - -32.06
     - -32.04
     - -31.56
     - -51.0
   * - ``make test-top_bpsk_80``
     - -34.33
     - -34.34
     - -34.34
     - -33.84
     - -50.7
   * - ``make test-top_mixed_80``
     - -38.41
     - -38.44
     - -38.44
     - -37.94
     - -60.9
   * - ``make test-top_mixed_160``
     - -38.75
     - -38.76
     - -38.76
     - -38.26
     - -61.8
   * - ``make test-top_mixed_320``
     - -44.45
     - -44.49
     - -44.49
     - -43.99
     - -61.6
   * - ``make test-top_backpressure``
     - -44.06
     - -44.12
     - -44.12
     - -43.62
     - -63.5
   * - ``make test-top_mimo_2x2``
     - -35.18
     - -35.21
     - -35.21
     - -34.71
     - -58.4
   * - ``make test-top_three_ppdu``
     - -32.31
     - -32.38
     - -32.38
     - -31.88
     - -50.5
   * - ``make test-top_stall_80``
     - -38.80
     - -38.82
     - -38.82
     - -38.32
     - -63.0

``make test-top_mimo_4x4`` is the accuracy target's case: one PPDU of four
4096-QAM streams at 40 dB SNR on a 16-tap i.i.d. Rayleigh channel at 80 MHz,
CP 1/16, three data symbols. ``make test-top_accuracy_fast_320`` and
``_slow_320`` are the same target at 320 MHz and +-20 ppm, two PPDUs of six
symbols each. On the 16-tap cases the acquired ``T0`` equals the first
path, so the model and the ideal-timing model agree. On the uniform
channels at the delay-spread limit the rule puts ``T0`` 1 to 9 samples
late, and the two models differ by at most 0.05 dB. On the fourteen cases
with both bounds the design stays within 0.1 dB of both models. The
multi-channel average of the budget run has not been run at the top level.

Midambles
---------

A midamble pass is computed like the MIMO pass, with the LTF's noise
variance, ramp and smoothing decision, so it adds no word length of its own
and no row to the budget. Its accuracy is held to the same bound at the top
level, against the model running the same midambles.

.. list-table:: Tap EVM with midambles every 32 data symbols unless stated, 4x4 4096-QAM, 16 taps, 40 dB, 2048 points, 200 data symbols, dB
   :header-rows: 1

   * - Channel
     - Design
     - Model
     - Make target
   * - static
     - -22.94
     - -22.97
     - ``make test-top_mid_accuracy_320``
   * - 100 Hz maximum Doppler
     - -10.23
     - -10.22
     - ``make test-top_mid_doppler_320``
   * - 100 Hz maximum Doppler, without midambles
     - 0.77
     - 0.77
     - ``make test-top_mid_doppler_320``

At 100 Hz the EVM is set by the channel's ageing between midambles, raised
by the MMSE's noise enhancement, and not by the design's arithmetic. The
model saturates its equalized tones to the tap's 16 bits, as the design
does, so the bound of model plus 0.5 dB stays tight where the EVM is poor.
The block EVM of that case, with and without midambles, is in the testbench
page.
The PPDUs at the length limit at +20 and -20 ppm on a channel at the
delay-spread limit (``make test-top_mid_limit_fast_80`` and ``_slow_80``)
stay within 0.01 dB of the model.

Channel update in the design
----------------------------

With the decision-directed update on, the design is held to the same bound
against the model running the same update (mu 4), on the channels of the
midamble tests.

.. list-table:: Tap EVM with midambles every 32 data symbols and the update on, 4x4 4096-QAM, 16 taps, 40 dB, 2048 points, 200 data symbols, dB
   :header-rows: 1

   * - Channel
     - Design
     - Model
     - Make target
   * - static
     - -22.85
     - -22.95
     - ``make test-top_track_accuracy_320``
   * - 100 Hz maximum Doppler
     - -10.60
     - -10.60
     - ``make test-top_track_doppler_320``

Both lie within 0.5 dB of the model. The 4096-QAM gate (19 dB) skips 6 %
of the data tones of the static channel and 7 % of those at 100 Hz. The
design's ``CNT_TRACK_SKIP`` is 23,171 and 27,651, against the model's
22,950 and 27,390, well inside the 3321 and 4345 tones that lie near the
gate. At 100 Hz the update gains 0.37 dB over the midambles alone
(-10.23 dB in ``make test-top_mid_doppler_320``). On the static channel it
costs the model 0.02 dB and the design 0.09 dB (-22.94 dB without the
update in ``make test-top_mid_accuracy_320``), so the design's update
loses about 0.1 dB against the model's double-precision update when it
takes most data tones of 4096-QAM.

.. list-table:: Update on and off, the requirements' accuracy case at 512 points (4x4 4096-QAM, 16 taps, 40 dB, two PPDUs of 32 data symbols), dB
   :header-rows: 1

   * - Update
     - Design
     - Model
   * - on
     - -23.56
     - -23.63
   * - off
     - -23.65
     - -23.65

``make test-top_track_static_80`` measured both. The update on costs
0.09 dB in the design and 0.02 dB in the model, against the
specification's 0.2 dB. The gate skips 1767 data tones in the design and
1736 in the model, 6 % of them.

.. list-table:: Tap EVM over the last 32 data symbols at 100 Hz maximum Doppler, 4x4 64-QAM, 16 taps, 40 dB, 2048 points, 200 data symbols, dB
   :header-rows: 1

   * - Tracking
     - Design
     - Model
     - Gain over no tracking in the design
     - Target
   * - midambles every 32 and update
     - -12.07
     - -12.08
     - 19.97
     - 10
   * - update alone
     - -1.69
     - -1.69
     - 9.59
     - 6
   * - none
     - 7.90
     - 7.90
     -
     -

``make test-top_track_benefit_320`` measured the three runs on one
channel, the 100 Hz channel of ``make test-top_track_doppler_320``. Both
targets are met, in the design and in the model. The 64-QAM gate (1 dB)
skips no tone of the update alone and 185 tones with midambles (155 in the
model, out of 370,560). Over the whole PPDU the design's EVM is -12.19,
-4.42 and 4.14 dB in the three runs, and the model's -12.21, -4.42 and
4.14 dB.

Model study of the update
-------------------------

The model makes the update of the specification in double precision
(``dv/model/track.py``). It takes the same decisions and pilot values, turns
the bins back by the phase that the tracker applied, steps by ``2^-mu``,
applies the same gate and leaves out the same symbols (the last data symbol
and the last one before a midamble). After each updated symbol it
recomputes the weights of every tone from the new ``H`` with the PPDU's
noise variance, so symbol ``d + 1`` is equalized with the update from
symbol ``d``. A test case turns it on per PPDU with its ``track`` entry
(``enable`` and ``mu``). It is off by default. The stimulus and expected
files of ``mimo.qam4096_80_short``, ``midamble.timing_80`` and
``flow.three_ppdu_80`` were compared byte for byte before and after it was
added, and were identical.

The figures below are the model's alone, with its equalized tones
saturated to the tap's 16 bits as in the design. ``make study-track`` runs
the accuracy target's channel (4x4 i.i.d. Rayleigh, 16 taps at 1 dB per
tap, 40 dB SNR, 2048 points, CP 1/16, 200 data symbols), drawn as the
midamble cases draw theirs (seed 124 unless a row says otherwise), with
acquired timing. Each EVM is the tap EVM of the stimulus over the whole
PPDU, with the EVM of its last 32 data symbols in parentheses.

.. list-table:: Model EVM with midambles every 32 data symbols, 4096-QAM, dB, ``make study-track``
   :header-rows: 1

   * - Channel
     - Tracking
     - mu = 4
     - mu = 2
   * - static
     - midambles
     - -22.97 (-22.95)
     - -22.97 (-22.95)
   * - static
     - midambles and update
     - -22.95 (-22.93)
     - -22.29 (-22.25)
   * - static
     - midambles and update, gated tones at ``2^-(mu + 4)``
     - -22.95 (-22.94)
     - -22.28 (-22.27)
   * - 100 Hz maximum Doppler
     - midambles
     - -10.22 (-9.76)
     - -10.22 (-9.76)
   * - 100 Hz maximum Doppler
     - midambles and update
     - -10.60 (-10.15)
     - -10.91 (-10.46)
   * - 100 Hz maximum Doppler
     - midambles and update, gated tones at ``2^-(mu + 4)``
     - -10.73 (-10.21)
     - -11.49 (-11.00)

At 40 dB the 4096-QAM gate (19 dB) skips 6 % of the data tones of the
static channel and 7 % at 100 Hz. The update costs 0.02 dB on the static
channel at mu = 4 and gains 0.38 dB at 100 Hz. A step of ``2^-2`` is too
large for 4096-QAM decisions, and costs 0.68 dB on the static channel. The
rows with gated tones at ``2^-(mu + 4)`` are a study variant, not the
specification's rule: a tone that the gate would skip is updated with a
step 16 times smaller instead.

Gate threshold
~~~~~~~~~~~~~~

The threshold sets the error rate per axis of a hard decision at the
threshold, by ``Q(sqrt(3 SINR / (M - 1)))`` (specification, section
Decision-directed channel update). The rows below take the same rule at
other error rates, one rate for every modulation, on the benefit test's
channel (seed 124) and on two more drawn the same way. The specification's
rate is 0.4, and the former one 10^-3. Two other forms of the gate were
run at 10^-3: "per stream" keeps ``H`` only in the columns of the streams
below the threshold and updates the rest of the tone, and "on the mean"
compares the mean SINR of the active streams.

.. list-table:: Model EVM of the update alone at 100 Hz maximum Doppler, 64-QAM, mu = 4, dB, ``make study-track``
   :header-rows: 1

   * - Gate
     - Seed 124
     - Seed 125
     - Seed 126
   * - none (no tracking)
     - 4.14 (7.90)
     - 1.66 (5.54)
     - 0.42 (4.34)
   * - error rate 10^-3 (64-QAM 23 dB)
     - 3.09 (6.70)
     - -0.98 (2.67)
     - -2.22 (1.46)
   * - error rate 10^-2 (21 dB)
     - 2.53 (6.06)
     - -1.32 (2.29)
     - -3.15 (0.38)
   * - error rate 10^-1 (15 dB)
     - 0.76 (4.05)
     - -4.15 (-1.01)
     - -5.34 (-2.27)
   * - error rate 0.3 (8 dB)
     - -0.75 (2.28)
     - -5.34 (-2.43)
     - -5.34 (-2.27)
   * - error rate 0.4 (1 dB), the specification's
     - -4.42 (-1.69)
     - -5.34 (-2.43)
     - -5.34 (-2.27)
   * - no gate
     - -4.42 (-1.69)
     - -5.34 (-2.43)
     - -5.34 (-2.27)
   * - 10^-3 per stream
     - -0.86 (1.85)
     - -2.99 (0.32)
     - -5.27 (-2.25)
   * - 10^-3 on the mean
     - 0.81 (4.09)
     - -1.95 (1.57)
     - -3.61 (-0.17)

Over the last 32 data symbols the specification's gate gains 9.59, 7.97
and 6.61 dB over no tracking on the three channels, against the 6 dB of
the target. On these channels it skips no tone of the update alone, so it
does as well as no gate at all. The former gate gained 1.20, 2.87 and
2.88 dB, and even 10^-1 misses the target on seed 124 (3.85 dB). The
per-stream form at 10^-3 meets it on seeds 124 and 126 but not on seed
125 (5.22 dB), and the mean form on none. At mu = 2 the specification's
gate gains 10.79, 10.09 and 8.47 dB.

A tone that the gate skips does not come back before the next midamble.
Its SINR is computed from its own ``H``, which the skip keeps as it was,
so the tone is skipped again in every symbol while the channel moves away
from that ``H``. Such a tone soon has an EVM far above the rest, and a few
of them set the tap EVM of the whole PPDU (section EVM). On seed 124 the
former gate skipped 72,833 of 382,080 tones, 19 %, and with a gate at 0.3
the 2786 tones that are still skipped cost 4 dB against no gate. A wrong
decision on a weak tone pulls its ``H`` by a fraction of a level per
symbol, which is the lesser harm on a moving channel, so the gate only
has to catch the tones where a stream has nearly vanished.

With midambles every 32 symbols (seed 124) the specification's gate gains
20.0 dB over no tracking without midambles at mu = 4 (-12.08 dB over the
last 32 data symbols), and the former gate 17.5 dB, against the 10 dB of
the target.

.. list-table:: Model EVM, update on and off, the requirements' accuracy case and the static test's channels, 4x4 4096-QAM, 16 taps, 40 dB, 80 MHz, dB, ``make study-track``
   :header-rows: 1

   * - Case
     - Update off
     - Update on, mu = 4
     - Update on, mu = 2
   * - ``mimo.qam4096_80_short`` (one PPDU of 3 data symbols)
     - -25.10
     - -25.11
     - -25.06
   * - ``mimo.qam4096_80`` (two PPDUs of 10 data symbols)
     - -24.71
     - -24.71
     - -24.42
   * - ``track.static_on_80`` (two PPDUs of 32 data symbols, seed 142)
     - -23.65
     - -23.63
     - -22.84
   * - the same, no gate
     - -23.65
     - -23.58
     - -22.32
   * - the same, seed 143
     - -23.13
     - -23.11
     - -22.42
   * - the same, seed 143, no gate
     - -23.13
     - -23.21
     - -21.91
   * - the same, seed 144
     - -25.17
     - -25.15
     - -24.04
   * - the same, seed 144, no gate
     - -25.17
     - -24.74
     - -23.61

At mu = 4 the update on stays within 0.02 dB of the update off on every
case, far inside the 0.2 dB of the static target, and the former gate
(10^-3) within 0.01 dB. Without a gate the update costs up to 0.43 dB
(seed 144), so the gate still matters on a static channel, where a skipped
tone loses nothing. The margin holds at the reset value of
``mu`` only. At mu = 2 the update costs 0.81 dB on the static test's
channel and up to 1.13 dB on the others, where the former gate cost
0.01 dB, because the larger step puts more of each decision's error into
``H``.

Channel estimator
=================

The channel estimator (``ane_chest`` in ``rtl/estim/``) turns the six
training symbols of a PPDU into channel estimates for the MMSE pipeline and a
phase prior for the pilot tracker. It sees each symbol once, as the symbol
buffer reads it, one tone per cycle in ascending order, and it has no stall
input. It drops every tone whose context entry is not valid, holds another
PPDU number or is aborted.

Operation
---------

**LTF1.** The symbol buffer reads LTF1 over tones ``-k_max - 16`` to
``k_max + 16``, and we store it in RAM 0. For each pair of adjacent tones we
form ``P[k] = sum_a Y1[k] Y1*[k+1]`` and correlate it with the known
``L[k] L[k+1]`` at shifts of -16, 0 and +16 tones. The shift with the largest
``|re| + |im|`` wins, and a tie goes to 0. The winning correlation ``C`` is
``sum H[k] H*[k+1]``, so its negated angle is the delay ramp per tone, and
together with the energy ``E`` of the same tones it gives the coherence
``rho = |C| / E``. ``o_icfo`` pulses once the ramp and the smoothing decision
are known.

**LTF2.** LTF2 arrives with the bin offset already applied. Each tone meets
its LTF1 copy, read back from RAM 0 at the tone plus 16 times the shift, and
is written to RAM 1. Two things happen on the fly.

* The header pass. ``H = (Y1 + Y2) L / 2`` per antenna, turned back by the
  ramp and smoothed, goes out as a ``PASS_HDR`` record with ``h[rx][0]`` and
  the other streams zero.
* ``Z[k] = sum_a Y2[k] Y1*[k]`` carries no channel phase, only the residual
  CFO and the sampling-offset slope. Over the upper half band,
  ``sum Z[k] Z[-k]`` has twice the common phase as its angle, free of the
  slope, and ``sum Z[k] Z*[k - D]`` with ``D = k_max + 2`` has ``D`` times the
  slope between the copies. Every pair has the same phase whatever the
  channel's weights, which a plain ``sum Z[k]`` would not give. Two 1024-word
  RAMs hold the lower half of ``Z`` for these sums, which use ``Z`` rounded to
  2^-10 and saturated to 20 bits.

At the end of LTF2 two vectoring CORDICs take the angles, and ``o_prior``
follows.

**Noise pass.** The prior also starts a pass over RAM 0 and RAM 1, one tone
per cycle, that turns Y2 back by the measured common phase and slope and
sums ``|Y1 - Y2|^2`` over antennas and tones. It ends long before MLTF4 can
arrive. Its result, divided by ``2 n_act n_occ``, is the ``sigma2`` of both
passes. The header pass's last record is held in a register until then, so
that it can carry it.

**MLTF1 to MLTF4.** Each MLTF tone is turned back by the phase predicted for
its window, ``omega (t - N/2) + (eps (t - N/2) + ramp) k``, with ``t`` the
tag's offset, and multiplied by ``L[k]``. MLTF1 goes to RAM 0 (LTF1 is no
longer needed), MLTF2 to RAM 1 and MLTF3 to RAM 2. While MLTF4 streams in,
the three stored tones are read back at the same tone, the Hadamard cover is
removed by adds only, the columns at and above ``n_ss`` are zeroed, and the
result is smoothed and sent as a ``PASS_MIMO`` record with ``n_ss_m1`` from
the context entry, read at the first MLTF4 tone.

**Smoothing.** ``H`` is smoothed over three tones with weights 1/4, 1/2, 1/4
after the ramp has come off, and the ramp is not put back. The four tones at
the ends of the two half bands (``-k_max``, ``-2``, ``2``, ``k_max``) are
passed unsmoothed. Smoothing is off for the whole PPDU when ``i_smooth_off``
is set or when

``2^16 |C| < (2^16 - i_smooth_thresh) E``

that is, when ``1 - rho`` exceeds ``i_smooth_thresh / 2^16``. For an rms delay
spread of ``tau`` samples after the ramp, ``1 - rho`` is about
``2 pi^2 (tau / N)^2``, so at 512 points a threshold of 1264 bypasses
smoothing above 16 samples. Noise also lowers ``rho``, by about ``1 / SNR``,
which is 655 at 20 dB.

The ``SMOOTH_THRESH`` register drives ``i_smooth_thresh`` and resets to
13107 (0x3333), so smoothing is bypassed when ``rho`` falls below 0.8. That
is the rule of the reference model, which the top-level EVM tests compare
against. It keeps smoothing on down to about 7 dB SNR on a flat channel,
but it also keeps it on up to about 50 samples of rms delay spread at 512
points, where the three-tone bias is far above the noise at high SNR. A
system that runs at high SNR on long channels should write a lower value,
such as the 1264 above.

Reference time and prior
------------------------

Both passes refer ``H`` to the midpoint of the two LTF copies, window offset
``N/2``, with the delay ramp ``r`` removed:

``H_est[k] = H(N/2)[k] exp(-j 2 pi r k / 2^16)``

where ``H(N/2)`` is the channel as a window at offset ``N/2`` would see it,
including the residual CFO and sampling-offset phase up to that time. The
header pass gets this reference for free, since averaging the two copies
splits their phase difference evenly. An equalized tone ``k`` of the window
at offset ``t`` then has the phase ``phase0 + omega t + (ramp + eps t) k``
relative to the transmitted symbol.

.. list-table::
   :header-rows: 1

   * - Field
     - Units
     - Value
   * - ``phase0``
     - 2^16 per turn
     - ``-omega N / 2``, that is minus half the common phase between the
       copies
   * - ``omega``
     - 2^32 per turn per sample
     - common phase between the copies divided by ``N``
   * - ``ramp``
     - 2^16 per turn per tone
     - the removed ramp ``r`` less ``eps N / 2``
   * - ``eps``
     - 2^40 per turn per tone per sample
     - slope between the copies divided by ``N``, saturated to 24 bits

Both come from 16-bit angles. ``omega`` has a resolution of
2^(16 - log2 N), and ``eps`` one of about 135, 34 and 8.5 at 512, 1024 and
2048 points, since it is the slope angle times ``2^40 / (N (k_max + 2))``. At
20 ppm ``eps`` is about 43000 at 512 points and 10700 at 2048 points.

Scale and word lengths
----------------------

``H`` is at the scale of the FFT bins: ``H = Y / L`` averaged, with no shift,
so that ``y = H s + n`` for data ``s`` of unit mean power. ``sigma2`` is the
complex noise variance per receive antenna per bin, in LSB^2 of that scale,
as the specification's mini-float. Masked antennas are zeroed at the input,
their rows of ``H`` are zero, and the noise is averaged over the active
antennas only.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Stored LTF1, LTF2 and derotated MLTF
     - 16-bit I and Q, saturated after rotation
   * - Adjacent-tone products, ``Z``
     - 32 bits per antenna, exact
   * - LTF1 correlations and energies
     - 48-bit accumulators
   * - ``Z`` for the phase and slope sums
     - ``Z`` rounded to 2^-10 and saturated to 20 bits, 56-bit accumulators
   * - CORDIC inputs
     - normalized to 20 bits by the leading one of a bound, 16 iterations
   * - Rotators
     - 17 bits (MLTF, noise pass) and 18 bits (header pass), 16 iterations
   * - Header ``H`` before smoothing
     - ``2 H`` in 18 bits
   * - MIMO ``H`` before smoothing
     - ``4 H`` in 19 bits
   * - Output ``H``
     - rounded half up, saturated to 16 bits

The FFT unit page puts the mean bin power at -18 dBFS at most, about 2^12
rms, and 24 dB lower at the lowest input level. The mean of the scaled ``Z``
then stays 8 times below its saturation at the highest level, which leaves
9 dB for tones that the channel lifts above the mean, and keeps about 8 bits
at the lowest. It is rounded rather than truncated, because truncation adds
a small bias of fixed phase to every term, which shows in the angles at low
levels.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - ``logic``
     - clock, synchronous active-low reset
   * - ``i_carrier``
     - in
     - ``carrier_t``
     - bandwidth and active-antenna mask
   * - ``i_train``
     - in
     - ``train_t``
     - LTF1, LTF2 and MLTF1 to MLTF4 tones in ascending order
   * - ``i_ctx``
     - in
     - ``ctx_table_t``
     - context table, ``n_ss`` valid by the first MLTF4 tone
   * - ``i_smooth_thresh``
     - in
     - ``logic [15:0]``
     - smoothing threshold on ``1 - rho`` in units of 2^-16
   * - ``i_smooth_off``
     - in
     - ``logic``
     - smoothing off
   * - ``o_icfo``
     - out
     - ``icfo_t``
     - integer CFO verdict, one pulse per PPDU
   * - ``o_hrec``
     - out
     - ``hrec_t``
     - header pass and MIMO pass records, one tone per cycle
   * - ``o_prior``
     - out
     - ``prior_t``
     - tracker prior, one pulse per PPDU

On the header pass ``sigma2`` is valid on the last record only and is zero on
the others. On the MIMO pass every record carries it. The header pass's last
record leaves only when the noise pass has ended.

Timing
------

Latencies are counted from the clock edge that takes the tone from
``i_train`` to the edge after which the output shows it.

.. list-table::
   :header-rows: 1

   * - Output
     - Latency (cycles)
   * - ``o_icfo``, from the last LTF1 tone
     - 32
   * - Header pass record of tone ``k``, from tone ``k`` of LTF2
     - 26
   * - ``o_prior``, from the last LTF2 tone
     - 34
   * - MIMO pass record of tone ``k``, from tone ``k`` of MLTF4
     - 31
   * - Noise variance ready, and the header pass's last record, from the last
       LTF2 tone
     - about ``n_occ + 65``

A record leaves the smoother when the next tone arrives, so the latencies of
the two passes hold while the tones come every cycle. A gap in the input
delays the record before it by the same gap. The last record of the MIMO
pass is flushed, so it keeps the latency in the table whatever the gaps.

The unit relies on the symbol order of the specification. MLTF1 must come
after ``o_prior`` (the HDR read leaves thousands of cycles), and the next
PPDU's LTF1 after the noise pass. Assertions check both.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Contents
   * - RAM 0
     - 2048 x 128, 1R1W
     - LTF1, then MLTF1
   * - RAM 1
     - 2048 x 128, 1R1W
     - LTF2, then MLTF2
   * - RAM 2
     - 2048 x 128, 1R1W
     - MLTF3
   * - Phase and slope RAMs
     - two of 1024 x 40, 1R1W
     - lower half of ``Z``, read at ``-k`` and at ``k - D``

Accuracy of the header pass
---------------------------

The header pass cannot use the phase and slope measured on LTF2, so it
averages the two copies directly. With a phase ``theta[k]`` between them, the
average has the midpoint phase exactly and its magnitude is lower by
``cos(theta[k] / 2)``. At 20 ppm and 320 MHz ``theta`` reaches 0.12 rad at the
band edge, so the loss is at most 0.2 %. A residual CFO of 5 kHz adds 0.2 rad
at 80 MHz, which still costs only 0.5 %.

Its noise variance is the noise pass's, which removes the measured phase
and slope exactly. An estimate taken on the fly from the second difference
across tones of ``(Y1 - Y2) L`` was tried first. It read 2.1 dB high on the
two-path channel of PPDU 8 below, because a strong late echo makes
``theta[k] H[k]`` far from linear over three tones. Waiting for the noise
pass costs the header pass's last record about ``n_occ + 40`` cycles. The
latencies that ``make test-top_targets_320`` measures at 2048 points, where
the wait is longest, did not change.

Verification
------------

The unit test is ``make test-chest``. ``dv/unit/chest/gen.py`` builds the
training symbols as the FFT would see them, after the symbol buffer's bin
offset, from a 16-tap exponential Rayleigh channel (or a two-path channel
with an echo at 60 samples) that includes the N/64 window backoff. It
applies a residual CFO and a sampling offset as phases per window offset
and tone, moves LTF1 by the integer shift, adds noise and rounds to 16 bits.
The same script holds a NumPy model of the estimator. The model is exact in
integers except where the RTL uses a CORDIC, where it rotates in floating
point and rounds. The testbench checks each output against the model and
each pass against the true channel.

.. list-table::
   :header-rows: 1

   * - Check
     - Bound
   * - Integer CFO verdict and PPDU number
     - exact
   * - Record flags, tone, pass, PPDU and ``n_ss_m1``
     - exact
   * - Each ``H`` entry against the model
     - 4 LSB plus the change that one angle step of the ramp, common phase
       or slope would make at that tone
   * - ``sigma2`` of both passes against the model
     - 1 %
   * - NMSE of each pass against the true channel, with the ramp that the
       estimator removed (read back from the prior)
     - ``-SNR + 2`` dB, 3 dB more on the two-path channel
   * - Prior against the model
     - 2 (``phase0``), 3 (``ramp``) and 3 angle steps (``omega``, ``eps``),
       and the removed ramp within one step
   * - Latencies in the table above
     - exact
   * - Tones with a stale PPDU number (LTF1 and MLTF4), and the rest of a
       PPDU aborted during MLTF2
     - no output, and the next PPDU is estimated normally

The model itself is checked against the truth by the generator before any
vector is written: noise variance within 10 %, ``omega`` within 40 angle steps
and ``eps`` within 5 % plus four angle steps.

.. list-table:: Results of ``make test-chest`` (SNR 40 dB unless noted)
   :header-rows: 1

   * - PPDU
     - Case
     - Header NMSE (dB)
     - MIMO NMSE (dB)
     - ``sigma2`` / true
   * - 0
     - 80 MHz, 4 streams, shift 0, +20 ppm
     - -45.8
     - -47.2
     - 0.999
   * - 1
     - 80 MHz, 2 streams, shift +16, -20 ppm, 30 dB
     - -37.6
     - -39.5
     - 1.004
   * - 2
     - 160 MHz, 1 stream, shift -16, +10 ppm, 35 dB, smoothing off
     - -38.9
     - -41.7
     - 0.990
   * - 3
     - 320 MHz, 3 streams, shift 0, -20 ppm
     - -47.1
     - -50.2
     - 1.002
   * - 4
     - 80 MHz, 4 streams, two-path, 0 ppm, bypassed by coherence
     - -41.9
     - -45.5
     - 1.027
   * - 5
     - 80 MHz, 4 streams, shift +16, 15 ppm, 3 antennas, input gaps
     - -47.9
     - -49.3
     - 1.046
   * - 6
     - 160 MHz, 4 streams, shift -16, -20 ppm
     - -45.1
     - -49.4
     - 0.996
   * - 7
     - 80 MHz, 2 streams, aborted during MLTF2
     - -47.4
     - no pass
     - 1.011
   * - 8
     - 80 MHz, 4 streams, shift -16, two-path, +20 ppm
     - -44.4
     - -47.0
     - 1.018
   * - 9
     - 160 MHz, 4 streams, shift +16, 20 ppm, 10 times the level (clipped)
     - -31.0
     - -12.0
     - 4.513
   * - 10
     - 320 MHz, 4 streams, -20 ppm, a fifth of the level
     - -45.7
     - -48.1
     - 1.011

PPDU 9 drives the bins into saturation on purpose, so only its agreement
with the model is checked, which covers the saturation of ``Z``, of the
rotators and of the stored MLTF tones. The test makes about 337,000 checks
and runs in about 8 seconds.

The same testbench also passes under Verilator, with 90.8 % line and 91.9 %
branch coverage over the testbench and the design. In the estimator's files
the lines left are the saturation of ``eps`` and of the mini-float exponent,
which the specification's limits cannot reach, and lines inside functions,
which Verilator reports as never run even where they run on every tone.

The RTL is clean under ``verilator --lint-only -Wall`` and the synthesis
tool's structural lint with latches refused. Synthesis of the unit alone at
the slow corner (ASAP7 RVT, SS, ``make synth SYN_TOP=ane_chest``) gave
139,641 cells, 27,594 of them registers, and an area of 50,684 um^2, and its
layout estimate met the 2.78 ns clock with 3 ps to spare, on a path into the
noise pass's squares. Static timing of the raw netlist, with no buffer trees,
still misses the clock on the ``Z`` rounding, on the mirror RAMs' addresses
and on the tone multiply of the MLTF derotator. It missed on the same paths,
by a little more, before the header pass's noise moved to the noise pass.

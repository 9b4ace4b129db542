Channel estimator
=================

The channel estimator (``ane_chest`` in ``rtl/estim/``) turns the six
training symbols of a PPDU into channel estimates for the two MMSE lanes and
a phase prior for the pilot tracker, and estimates the channel again from
each midamble. It sees each symbol once, as the symbol
buffer reads it, two adjacent tones per cycle in ascending pairs, and it has
no stall input. Every stage works on the whole pair in the same cycle, so a
pass of ``n_occ`` tones takes ``n_occ / 2`` cycles. It drops every pair whose
context entry is not valid, holds another PPDU number or is aborted.

The pairs of LTF2, MLTF1 to MLTF4 and MID are ``(-k_max, -k_max + 1)`` up to
``(-3, -2)``, then ``(2, 3)`` up to ``(k_max - 1, k_max)``. Below DC the
lower tone of a pair is odd and above DC it is even. The records leave in
the same pairs, with the even tone on lane 0 (``o_hrec[0]``) and the odd tone
on lane 1, so each lane sees its own tones in ascending order.

Operation
---------

**LTF1.** The symbol buffer reads LTF1 as pairs from tone ``-k_max - 16`` up
to ``k_max + 17``, and we store it in store 0. The last tone is one past the
range of the check and is never used. For each pair of adjacent tones we
form ``P[k] = sum_a Y1[k] Y1*[k+1]`` and correlate it with the known
``L[k] L[k+1]`` at shifts of -16, 0 and +16 tones. A pair ``(k, k+1)``
brings two products, ``P[k-1]`` across from the previous pair and ``P[k]``
inside it, and the weights of both come from one sign generator that runs
15 tones ahead. The shift with the largest ``|re| + |im|`` wins, and a tie
goes to 0. The winning correlation ``C`` is ``sum H[k] H*[k+1]``, so its
negated angle is the delay ramp per tone, and together with the energy ``E``
of the same tones it gives the coherence ``rho = |C| / E``. ``o_icfo``
pulses once the ramp and the smoothing decision are known.

**LTF2.** LTF2 arrives with the bin offset already applied. Each pair meets
its LTF1 copy, read back from store 0 at the same tones plus 16 times the
shift, and is written to store 1. Two things happen on the fly.

* The header pass. ``H = (Y1 + Y2) L / 2`` per antenna, turned back by the
  ramp and smoothed, goes out as ``PASS_HDR`` records with ``h[rx][0]`` and
  the other streams zero.
* ``Z[k] = sum_a Y2[k] Y1*[k]`` carries no channel phase, only the residual
  CFO and the sampling-offset slope. Over the upper half band,
  ``sum Z[k] Z[-k]`` has twice the common phase as its angle, free of the
  slope, and ``sum Z[k] Z*[k - D]`` with ``D = k_max + 2`` has ``D`` times the
  slope between the copies. Every pair has the same phase whatever the
  channel's weights, which a plain ``sum Z[k]`` would not give. Two RAMs hold
  the lower half of ``Z``, one pair per row, which use ``Z`` rounded to
  2^-10 and saturated to 20 bits. An upper pair ``(k, k+1)`` needs exactly
  one lower pair from each: its mirror ``(-k-1, -k)`` with the lanes crossed,
  and ``(k - D, k + 1 - D)``, which is a lower pair because ``D`` is odd.

At the end of LTF2 two vectoring CORDICs take the angles, and ``o_prior``
follows.

**Noise pass.** The prior also starts a pass over stores 0 and 1, one pair
per cycle, that turns Y2 back by the measured common phase and slope and
sums ``|Y1 - Y2|^2`` over antennas and tones. It ends long before MLTF4 can
arrive. Its result, divided by ``2 n_act n_occ``, is the ``sigma2`` of both
passes. The header pass's last pair is held in a register until then, so
that it can carry it.

The pass belongs to the PPDU of the last LTF2, and we watch that PPDU's
context entry while it runs. Once the entry shows an abort, or no longer
holds the PPDU, the pass stops reading, gives no ``sigma2`` and drops the
held last pair, so an aborted PPDU's header pass has no last record. The
stores are then free for the next PPDU's LTF1 (see Timing).

**MLTF1 to MLTF4.** Each MLTF pair is turned back by the phase predicted for
its window, ``omega (t - N/2) + (eps (t - N/2) + ramp) k``, with ``t`` the
tag's offset, and multiplied by ``L[k]``. MLTF1 goes to store 0 (LTF1 is no
longer needed), MLTF2 to store 1 and MLTF3 to store 2. While MLTF4 streams
in, the three stored pairs are read back at the same tones, the Hadamard
cover is removed by adds only, the columns at and above ``n_ss`` are zeroed,
and the result is smoothed and sent as ``PASS_MIMO`` records with
``n_ss_m1`` from the context entry, read at the first MLTF4 pair.

**Midambles.** A midamble is handled like MLTF1 to MLTF4, with ``n_mid``
symbols in place of four (1, 2, 4 and 4 for ``n_ss`` of 1 to 4, from
``n_ss_m1`` of the context entry). MID symbol ``m`` (``tag.mid``) is turned
back by the phase predicted for its own window offset and multiplied by
``L[k]``. The symbols before the last are written to stores 0 to
``n_mid - 2``, which are free by then. The last one (``tag.mid = n_mid - 1``)
reads them back while it streams in, is despread with the first ``n_mid``
columns of the Hadamard matrix and a scale of ``1/n_mid``, and leaves as
``PASS_MID`` records. The ramp, the smoothing decision and ``sigma2`` are
those of the LTF, and the prior sent to the pilot tracker is unchanged.

The despreading keeps ``4 H`` for every group size, so it shares the MIMO
pass's adders and smoother. Two symbols enter the four-point transform twice
(``Y0, Y1, Y0, Y1``) and a single one four times. Column 0 then holds
``2 (Y0 + Y1) L`` or ``4 Y0 L``, column 1 of a pair holds ``2 (Y0 - Y1) L``,
and the other columns come out zero. Since a midamble of one symbol stores
nothing, it reads nothing either.

Each midamble gives a new estimate referred to the LTF midpoint by the
prediction. Whatever phase and slope error the prediction has at the
midamble's time stays in the new ``H``. The pilot tracker measures each data
symbol against the weights in use, so it follows that error.

**Aborts.** The MIMO and midamble passes belong to the PPDU of the last
MLTF or MID pair taken. We watch its context entry through a register, as
for the noise pass. Once the entry shows an abort or holds another PPDU, the
pass stops writing and reading the stores and drops its records at the next
edge, including those of pairs still in the derotators. Store 0 is then free
for the next PPDU's LTF1 under the rule given under Timing, whether the
abort came during an MLTF or during a midamble.

**Derotation.** Both tones of a pair are turned in the same cycle. The
upper tone's phase is the lower tone's plus one slope, so one product
``slope * k`` serves both. The product is split into the low and high
halves of the slope, each with its own register of the tone, and summed a
cycle later. The phases of both tones are rounded to 16-bit angles for the
rotating CORDICs.

**Smoothing.** ``H`` is smoothed over three tones with weights 1/4, 1/2, 1/4
after the ramp has come off, and the ramp is not put back. The smoother
holds one pair. The lower tone takes its left neighbour from the previous
pair, and the upper tone takes its right neighbour from the next pair, so a
pair leaves when the next one arrives. The four tones at the ends of the two
half bands (``-k_max``, ``-2``, ``2``, ``k_max``) are passed unsmoothed. They
are lane 0 of the first pair, lane 1 of the last pair below DC, lane 0 of the
first pair above DC and lane 1 of the last pair, so nothing is smoothed
across DC or past the band edges. Smoothing is off for the whole PPDU when ``i_smooth_off``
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
   * - Stored LTF1, LTF2 and derotated MLTF and MID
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
   * - MIMO and midamble ``H`` before smoothing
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
     - LTF1, LTF2, MLTF1 to MLTF4 and MID as ascending pairs of adjacent
       tones
   * - ``i_ctx``
     - in
     - ``ctx_table_t``
     - context table, ``n_ss`` valid by the first MLTF4 pair and held
       through every midamble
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
     - ``hrec_lanes_t``
     - header, MIMO and midamble pass records, both lanes valid in the
       same cycle, the even tone on lane 0 and the odd tone on lane 1
   * - ``o_prior``
     - out
     - ``prior_t``
     - tracker prior, one pulse per PPDU

Both lanes carry the same ``pass``, ``ppdu``, ``n_ss_m1``, ``first``,
``last`` and ``sigma2``. On the header pass ``sigma2`` is valid on the last
pair only and is zero on the others. On the MIMO and midamble passes every
record carries it. The header pass's last pair leaves only when the noise pass has ended,
and never if the PPDU is aborted before that.

Timing
------

Latencies are counted from the clock edge that takes a pair from
``i_train`` to the edge after which the output shows it.

.. list-table::
   :header-rows: 1

   * - Output
     - Latency (cycles)
   * - ``o_icfo``, from the last LTF1 pair
     - 34
   * - Header pass, first pair, from the first LTF2 pair
     - 31
   * - ``o_prior``, from the last LTF2 pair
     - 41
   * - MIMO pass, first pair, from the first MLTF4 pair
     - 34
   * - MIMO pass, last pair, from the last MLTF4 pair
     - 34
   * - Midamble pass, first pair, from the first pair of the last MID
       symbol
     - 34
   * - Midamble pass, last pair, from the last pair of the last MID symbol
     - 34
   * - Noise variance ready, and the header pass's last pair, from the last
       LTF2 pair
     - ``n_occ / 2 + 79``: 319, 559 and 1039 at 512, 1024 and 2048 points
   * - Noise pass, MIMO pass or midamble pass stopped by an abort, from
       the edge after which ``i_ctx`` shows it
     - 2

A pair leaves the smoother when the next pair arrives, so the latencies of
the two passes hold while the pairs come every cycle. A gap in the input
delays the pair before it by the same gap. The last pair of the MIMO and
midamble passes is flushed, so it keeps the latency in the table whatever
the gaps.

At 2048 points a pass reads 960 pairs. The MIMO pass therefore ends 34
cycles after the last MLTF4 pair, and 993 cycles after the first one when
MLTF4 is read without gaps. The header pass's records follow LTF2 at the
same rate, and its last pair waits 1039 cycles after the last LTF2 pair for
the noise variance, well inside the HDR symbol that the symbol buffer writes
meanwhile.

The midamble pass has the MIMO pass's latency, because it runs through the
same pipeline. Its last record leaves 34 cycles after the last pair of the
last MID symbol, so the estimator adds no more to the midamble's weight
timing than it does to the MIMO pass's after MLTF4. The top-level figure
for midambles, against the specification's bound of one data symbol
period, has not been measured yet.

The unit relies on the symbol order of the specification. MLTF1 must come
after the noise pass has read LTF1 back, which the HDR read's wait for the
header pass ensures. The symbols of an MLTF group or a midamble must come in
order and whole, and the next PPDU's LTF1 must come after the noise pass, or
after the PPDU has been aborted. An abort reaches each pass through a
register, which compares the context entry with the PPDU number of the last
LTF2 (noise pass) or of the last MLTF or MID pair (MIMO and midamble
passes), and the pass stops at the edge after it. Its last reads and writes
of the stores are in the cycle after the entry changes. The next PPDU's
first LTF1 pair may therefore be on ``i_train`` in that same cycle, to be
taken at the second edge after the entry changed. This adds nothing to the
latencies of a PPDU that is not aborted.

``a_noise_alone`` checks the order over the whole pass, including the LTF1
reads that go on for about 24 cycles after ``o_busy`` falls, and
``a_abort_ends_noise`` checks that the pass reads nothing and gives no result
from the cycle after an abort is registered. ``a_abort_ends_pass`` does the
same for the MIMO and midamble passes, and ``a_store0_one_writer`` catches
an LTF1 that meets one of their writes. ``a_group_in_order`` and
``a_group_whole`` check that every symbol of a group continues the group of
its PPDU and midamble in order, and that nothing else starts while the group
is open and its PPDU live. ``a_training_after_prior`` and
``a_mid_after_noise`` check that an MLTF or MID symbol comes after its own
PPDU's prior, and a MID symbol after its noise variance.
``a_no_store_during_despread`` checks that no store is written while the
last symbol of a group reads them. The unit test leaves the length
of the HDR read plus 200 cycles between LTF2 and MLTF1 for the same reason.

Memories
--------

The three training stores are built the same way (``ane_chest_store``).
Each has an even-tone half and an odd-tone half of 1024 rows, and each half
has its own address, the tone shifted right by one. The rows, enables and
write data are registered inside the store before they reach the macros, so
a read returns its pair two cycles later. A pair always puts one
tone into each half, but the two rows differ below DC, where the pair
``(-3, -2)`` takes row 510 of the odd half and row 511 of the even half.
LTF1 is read back 16 tones away from where LTF2 is, and its own pairs start
on an odd tone across the whole band, so one row of pairs could not serve
both symbols.

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Contents
   * - Store 0
     - even and odd halves, 1024 x 128 each, 1R1W
     - LTF1, then MLTF1, then MID 0 of each midamble of two or four
   * - Store 1
     - even and odd halves, 1024 x 128 each, 1R1W
     - LTF2, then MLTF2, then MID 1 of each midamble of four
   * - Store 2
     - even and odd halves, 1024 x 128 each, 1R1W
     - MLTF3, then MID 2 of each midamble of four
   * - Phase and slope RAMs
     - two of 512 x 80, 1R1W
     - lower half of ``Z``, one pair per row, read at the mirror pair and at
       the pair ``D`` tones below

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
pass costs the header pass's last pair about ``n_occ / 2 + 48`` cycles. The
latencies that ``make test-top_targets_320`` measures at 2048 points, where
the wait is longest, did not change.

Verification
------------

The unit test is ``make test-chest``. ``dv/unit/chest/gen.py`` builds the
training symbols as the symbol buffer reads them, in ascending pairs after
the bin offset, from a 16-tap exponential Rayleigh channel (or a two-path channel
with an echo at 60 samples) that includes the N/64 window backoff. It
applies a residual CFO and a sampling offset as phases per window offset
and tone, moves LTF1 by the integer shift, adds noise and rounds to 16 bits.
LTF1 gets one more tone at ``k_max + 17``
with a random value, as the symbol buffer reads it. The same script holds a
NumPy model of the estimator, which works tone by tone over the occupied
band and knows nothing of pairs or lanes. The model is exact in integers
except where the RTL uses a CORDIC, where it rotates in floating point and
rounds.

Midambles are sent as MID symbols at the window offsets of the air
interface page's symbol positions, for the case's CP, period and data
symbol count, over a channel that has moved since the preamble (60 % of its
amplitude drawn afresh for each midamble). The reference receiver model has
no midamble pass yet, so the generator's model computes it with the same
function as its MIMO pass, which turns each symbol back for its own window
and despreads over the first ``n_mid`` columns with a scale of ``4 / n_mid``. The testbench checks both lanes of every output pair against the
model and each pass against the true channel. Every occupied tone is
checked at 512, 1024 and 2048 points, which covers the band edges, the
pairs on both sides of DC and the smoothing across every pair boundary.

.. list-table::
   :header-rows: 1

   * - Check
     - Bound
   * - Integer CFO verdict and PPDU number
     - exact
   * - Record flags, tone, pass, PPDU and ``n_ss_m1`` of each lane, and
       both lanes valid together
     - exact
   * - Each ``H`` entry against the model
     - 4 LSB plus the change that one angle step of the ramp, common phase
       or slope would make at that tone, and 4 LSB alone on a midamble pass
       whose ``omega``, ``eps`` and removed ramp equal the model's
   * - ``sigma2`` of both passes against the model
     - 1 %
   * - NMSE of each pass against the true channel, with the ramp that the
       estimator removed (read back from the prior)
     - ``-SNR + 2`` dB, 3 dB more on the two-path channel
   * - The same for a midamble pass, against the channel of the midamble
       turned by the phase and slope that the estimator's prior misses at
       the midamble's mean window offset
     - ``-SNR + 2`` dB
   * - Prior against the model
     - 2 (``phase0``), 3 (``ramp``) and 3 angle steps (``omega``, ``eps``),
       and the removed ramp within one step
   * - Latencies in the table above, the first pair's where the second
       pair follows it directly
     - exact
   * - Pairs with a stale PPDU number (LTF1 and MLTF4), and the rest of a
       PPDU aborted during MLTF2
     - no output, and the next PPDU is estimated normally
   * - A PPDU aborted just after LTF2, and one aborted during its noise
       pass, each with the next PPDU's first LTF1 pair at the earliest edge
       that the rule under Timing allows
     - header records up to the last pair only, no ``sigma2``, and the next
       PPDU checked as above
   * - A PPDU aborted during MLTF1, one during MID 0 of a midamble of four,
       and one during the last MID symbol of a midamble of two, each with
       the next PPDU's first LTF1 pair at the earliest edge allowed
     - no record of the group cut, no store write after the abort, and the
       next PPDU, midambles included, checked as above

The model itself is checked by the generator before any vector is written.
Its tone grid, LTF signs and smoothing end tones must equal those of the
reference receiver model, and against the truth its noise variance must be
within 10 %, ``omega`` within 40 angle steps and ``eps`` within 5 % plus four
angle steps.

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
   * - 11
     - 320 MHz, 4 streams, shift -16, +20 ppm, input gaps
     - -45.9
     - -49.7
     - 1.018
   * - 12
     - 320 MHz, 2 streams, shift +16, two-path, -10 ppm, 35 dB
     - -43.7
     - -44.6
     - 1.007
   * - 13
     - 80 MHz, 2 streams, shift +16, 15 ppm, aborted just after LTF2
     - no last pair
     - no pass
     - none
   * - 14
     - 80 MHz, 4 streams, shift -16, -15 ppm, 35 dB, LTF1 right behind
       the abort
     - -42.4
     - -44.6
     - 1.003
   * - 15
     - 80 MHz, 3 streams, shift 0, 10 ppm, aborted 150 cycles after LTF2,
       during the noise pass
     - no last pair
     - no pass
     - none
   * - 16
     - 80 MHz, 4 streams, shift +16, 20 ppm, LTF1 right behind the abort
     - -47.2
     - -49.1
     - 0.982
   * - 17
     - 80 MHz, 1 stream, shift 0, +20 ppm, midambles
     - -46.8
     - -47.3
     - 1.026
   * - 18
     - 160 MHz, 2 streams, shift -16, -20 ppm, midambles, input gaps
     - -46.5
     - -49.8
     - 0.999
   * - 19
     - 80 MHz, 3 streams, shift +16, 15 ppm, midamble
     - -47.1
     - -50.1
     - 0.988
   * - 20
     - 80 MHz, 4 streams, shift 0, -15 ppm, aborted during MID 0 of its
       second midamble
     - -46.3
     - -49.0
     - 1.018
   * - 21
     - 80 MHz, 2 streams, shift +16, 10 ppm, LTF1 right behind the abort,
       aborted during the last MID symbol of its second midamble
     - -46.7
     - -49.6
     - 0.971
   * - 22
     - 80 MHz, 4 streams, shift -16, 20 ppm, 35 dB, LTF1 right behind the
       abort, midamble
     - -42.1
     - -45.4
     - 1.006
   * - 23
     - 320 MHz, 4 streams, shift 0, +20 ppm, midambles up to the length
       limit
     - -46.4
     - -49.7
     - 1.020
   * - 24
     - 80 MHz, 2 streams, shift 0, -10 ppm, aborted during MLTF1
     - -47.2
     - no pass
     - 1.014
   * - 25
     - 160 MHz, 1 stream, shift +16, -20 ppm, 35 dB, LTF1 right behind the
       abort, midambles
     - -43.4
     - -45.8
     - 0.999

The midamble passes of the same run are below. The offset is the window
offset of the midamble's last MID symbol. PPDU 23 carries 412 data symbols
at CP 1/4 with ``M = 16``, exactly 512 (N + C) of data and midamble samples,
and its 25th midamble is the last one such a PPDU can have, so its offset
is close to the largest that the length limit allows. The last column says
whether the estimator's prior equalled the model's, which holds the pass to
4 LSB of the model.

.. list-table:: Midamble passes of ``make test-chest``
   :header-rows: 1

   * - PPDU
     - ``n_mid``
     - CP, ``M``
     - Midamble, offset
     - NMSE (dB)
     - Prior as the model's
   * - 17
     - 1
     - 1/16, 16
     - 1 at 13,056, 2 at 22,400
     - -44.7, -44.7
     - no (ramp one step off)
   * - 18
     - 2
     - 1/8, 32
     - 1 at 46,848, 3 at 125,696
     - -47.1, -46.7
     - yes
   * - 19
     - 4
     - 1/4, 16
     - 1 at 16,512
     - -49.7
     - no
   * - 20
     - 4
     - 1/16, 16
     - 1 at 14,976, 2 aborted
     - -49.5
     - no
   * - 21
     - 2
     - 1/16, 16
     - 1 at 13,696, 2 aborted
     - -47.1
     - no (ramp one step off)
   * - 22
     - 4
     - 1/16, 16
     - 1 at 14,976
     - -45.5
     - no (ramp one step off)
   * - 23
     - 4
     - 1/4, 16
     - 1 at 66,048, 25 at 1,294,848
     - -50.1, -50.1
     - yes
   * - 25
     - 1
     - 1/16, 64
     - 1 at 78,336, 3 at 220,160
     - -40.4, -40.4
     - yes

PPDU 9 drives the bins into saturation on purpose, so only its agreement
with the model is checked, which covers the saturation of ``Z``, of the
rotators and of the stored MLTF tones. The test makes about 977,000 checks
and runs in about 50 seconds, 35 of them in the generator.

The same testbench runs under Verilator for the line and branch coverage
of ``make coverage``. PPDU 5 puts noise on its masked antenna, which the
estimator must zero at the input.

The RTL is clean under ``verilator --lint-only -Wall``, slang and the
synthesis tool's structural lint with latches refused. Synthesis of the unit
alone at the slow corner (ASAP7 RVT, SS, ``make synth SYN_TOP=ane_chest``)
gave 256,426 cells, 55,271 of them registers, an area of 68,193 um^2 and 112
``fakeregfile_128x64`` macros. The layout estimate of synthesis meets the
2.78 ns clock by 3 ps, on the phase accumulator of the LTF unit. Static
timing of the netlist meets setup at SS by 334 ps and hold at FF by 7.7 ps,
with 9,491 pins over the slew limit at SS that are left to the buffer trees
of layout.

Six paths were pipelined for that result. The rounding and the saturation
of ``Z`` take a stage each, and the sums over antennas two. The derotators'
tone product is split into the low and high halves of the slope, each with
its own register of the tone, ahead of the phase adds. The rows and enables
of the training stores and of the phase and slope RAMs are registered right
before the macros, because each drives every macro of its RAM, and the first
synthesis of the two-tone design missed by 392 ps on a store's read address.
The integer CFO check forms each
``|re| + |im|`` as the ones' complement plus the sign as a carry-in, and adds
the low and high halves of the 48-bit sum in successive stages (it met the
estimate by 2 ps as one add after a negation). The gain product of the
CORDICs is formed in two halves (see the common units' page), where the
header-pass derotator met the estimate by 4.8 ps.

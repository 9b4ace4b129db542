Detector, pilot tracker and demapper
====================================

These three units turn the symbol buffer's HDR and DATA tones into soft
bits. Each takes one tone per cycle with a fixed latency and has no stall
input. Each drops a tone whose context entry is not valid, holds another
PPDU number or is aborted, and each passes on only HDR and DATA tones.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Latency (cycles, input to output)
   * - Detector
     - ``ane_detector``
     - 10
   * - Pilot tracker
     - ``ane_pilot_track``
     - 248 for a data tone
   * - Demapper
     - ``ane_demapper``
     - 9

Detector
--------

For each tone the detector sends a weight read (``o_wrd``, bank
``tag.ppdu[0]``, the tone) and meets the answer ``WSTORE_RD_LAT`` cycles
later with the bins, which wait in a delay line. Sixteen ``ane_cmul``
instances form the products ``G[s][r] y[r]`` at full precision (33 bits),
two adder stages sum each row, and the row exponent is applied with rounding
half up and saturation to 16 bits:

``x[s] = sat16(round(2^(exp[s] - 15) * sum_r G[s][r] y[r]))``

So ``G`` is read as a 16-bit mantissa with 15 fraction bits, and the weight
former must write ``exp`` to that convention. HDR uses stream 0 only, DATA
the first ``n_ss`` streams, and the other streams are zero. The SINR, tone,
flags and tag pass through unchanged.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``i_ytone``
     - in
     - ``ytone_t``
     - tones from the symbol buffer
   * - ``i_ctx``
     - in
     - ``ctx_table_t``
     - drop check and ``n_ss``
   * - ``o_wrd``
     - out
     - ``wrd_t``
     - weight read, registered, one per kept tone
   * - ``i_wrec``
     - in
     - ``wrec_t``
     - weight row, ``WSTORE_RD_LAT`` cycles after ``o_wrd``
   * - ``o_eq``
     - out
     - ``eq_t``
     - equalized tone on the Q8 grid

Pilot tracker
-------------

The tracker measures the common phase and the sampling-offset slope of each
symbol on its own pilots and removes them from the same symbol's data
tones, with the running phase adder of *An FPGA 1Gbps Wireless Baseband MIMO
Transceiver* (section IV, receiver architecture, pilot phase and
feed-forward timing correction). The steps are those of the
specification's pilot-tracking section. We combine the streams, since both
effects are common to all of them, and weight each by its SINR, because an
unbiased MMSE output has the noise variance ``1 / SINR``. Without the
weights, a stream that the channel cannot resolve (more streams than the
channel's rank) brings large, noisy pilots that lead the common phase. The
weights are absolute over the whole symbol, so a pilot in a deep fade of
the channel, where every stream has a low SINR, adds little. In release 1.0
the weights were relative within each pilot, and such a pilot counted as
much as any other.

Each pilot is multiplied by its known sign ``L[k_p] (1 - 2 b7((u + s) mod
127))`` (``u = 0`` for HDR, ``dsym + 1`` for DATA) and weighted in three
stages, relative to the pilot's own largest SINR exponent ``E[p]`` first.
The first stage multiplies each stream by its 12-bit SINR mantissa and
finds ``E[p]`` over the active streams with a nonzero mantissa. The second
shifts each product right by ``11 + E[p] - e`` (``e`` the stream's
exponent), which rounds it down to the Q8 grid, and zeroes a stream with
``E[p] - e > 15``, a zero mantissa or no activity. The third adds the
streams with their signs into a 19-bit pilot.

The symbol's exponent ``E``, the largest ``E[p]``, is known only after the
last pilot, so the pilots wait in a pilot store (``ane_ram_1r1w``, 64 words
of the two axes, ``E[p]`` and a flag for a pilot with no live stream) while
a running maximum finds ``E``. The last pilot starts a replay at one pilot a
cycle. Each replayed pilot is shifted right by ``E - E[p]`` with rounding
half up (one bit more is kept, one is added and the sum is halved), and a
pilot with ``E - E[p] > 15`` or no live stream becomes 0. The strongest
stream of the strongest pilot then carries a weight in ``[1, 2)``, and the
sum of four such streams still fits the 19-bit pilot. For example, at 40 dB
(``E = 13``) a pilot whose streams are all near 0 dB (``E[p] = 0``) is
shifted by 13 and weighs about 2^-13 of a strong one, where release 1.0 gave
it the same weight. The replay delays the estimate by the pilot count plus
two cycles, so the data delay line is 66 cycles longer than in release 1.0
to cover 64 pilots.

The replayed pilots are derotated by the estimator's prior for the symbol's
offset ``t`` (``tag.offset``), ``phase0 + omega t + (ramp + eps t) k``,
computed once per symbol at the first pilot in a three-stage pipeline, well
before the replay begins.

The residual slope is found in two steps. The coarse slope is the angle of
the summed products of neighbouring pilots (30 tones apart, the pair across
DC left out) divided by 30, which cannot wrap within the specification's
sampling-offset limit. That sum telescopes, so it rests on the outer pilots
of each half band and is noisy. The fine slope uses the products of pilots
half the grid apart, ``z[p + P/2] z*[p]`` for ``P`` pilots, which all span
the same lag ``L = 15 P + 4`` tones (244, 484 and 964). The angle of their
sum is ``L`` times the slope, wrapped, so we subtract ``L`` times the coarse
slope, wrap the difference to half a turn, divide it by ``L`` with a
constant multiply and add the coarse slope back. Every pilot then counts
with a lever of ``L``, and the slope variance is within about 1.2 dB of a
least-squares fit over all pilots. The angle step also shrinks from 2^-16
of a turn over 30 tones to 2^-16 of a turn over ``L`` tones. Each pilot's
partner is read from the pilot store as the pilot arrives, and the two sums
share one vectoring CORDIC a cycle apart.

A second pass over the stored pilots rotates them back by the fine slope and
takes the common phase as the angle of their sum. The phase of tone ``k`` is
then

``theta(k) = prior(k) + phase + slope * k``

Phases are kept in 40 bits (2^40 per turn), so the running sum does not
drift over 1856 tones. Data tones pass through a delay line of 228 cycles
(``ane_ram_1r1w``, 256 words), and at 64 pilots the estimate is ready 8
cycles before the first data tone leaves it. At the first data tone the
corrector loads ``theta(-k_max)`` and the slope, then adds ``slope``,
``2 slope`` or ``4 slope`` as the tone steps by 1, 2 (a pilot skipped) or 4
(across DC). Four ``ane_cordic_rot`` instances (14 iterations) rotate the
streams by ``-theta(k)``. The phase, the slope and the previous tone of the
adder are reset to zero. Nothing valid leaves the rotators before the first
data tone loads them, but without the reset synthesis found that an unknown
phase could reach ``o_eq`` then, and ``make synth SYN_TOP=ane_pilot_track``
stopped on it. Pilots are consumed, and the output carries
``first`` on the first and ``last`` on the last data tone of the symbol.
``a_estimate_ready`` checks that the estimate in use belongs to the symbol
whose data tones are being corrected, and ``a_store_port_free`` that the
partner reads never meet the second pass on the estimator's pilot store.
``a_pilots_stored_in_order``, ``a_first_pilot_stored`` and
``a_store_free`` check that every pilot of a symbol is written, in order,
and never during a replay, and ``a_reference_largest`` that no replayed
pilot lies above ``E``.

With the channel update on, the reader sends the pilots a second time in
the data pass of a DATA symbol, in tone order among the data tones. We tell
them from the pilots of the pilot phase by what came before: a pilot that
follows a data tone of its own symbol belongs to the data pass. Such a
pilot skips the pilot store and goes through the data delay line and the
rotators like a data tone, so it is corrected with the same angle rule and
the same latency. Every tone of a DATA symbol's data pass then leaves on
``o_upd`` (``upd_tone_t``) with its corrected streams, its SINR, the pilot
flag and index, and the angle ``-theta(k)`` that the rotators applied,
rounded to 16 bits, in the same cycle as the tone on ``o_eq``. Pilots of the
data pass never reach ``o_eq``. With the update off the reader sends no
such pilots, ``o_eq`` is exactly as before, and ``o_upd`` carries the data
tones of DATA symbols, which the updater drops. ``a_pass_pilot_in_data``
checks that a data-pass pilot belongs to a DATA symbol and
``a_upd_with_eq`` that every DATA tone on ``o_eq`` is on ``o_upd`` in the
same cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``i_carrier``
     - in
     - ``carrier_t``
     - bandwidth (pilot count and grid)
   * - ``i_eq``
     - in
     - ``eq_t``
     - pilots first, then data tones, per symbol
   * - ``i_prior``
     - in
     - ``prior_t``
     - one per PPDU, kept per context entry
   * - ``i_ctx``
     - in
     - ``ctx_table_t``
     - drop check and ``n_ss``
   * - ``o_eq``
     - out
     - ``eq_t``
     - corrected data tones
   * - ``o_upd``
     - out
     - ``upd_tone_t``
     - data pass of a DATA symbol, pilots included, with the applied angle,
       to the channel updater

A symbol whose PPDU has no prior is measured against a zero prior.

Demapper
--------

The demapper computes the specification's soft bit exactly per axis. For
each bit it takes the nearest level (the hard decision ``u``) and the
nearest level across the closest boundary where that bit flips, found from
the bit's region in ``u`` with shifts and masks, and forms the squared
distance difference ``(s_h - s_o)(2x - s_h - s_o)`` in integers on the Q8
grid. Each of the 48 bit metrics is then scaled by
``SINR * c^2 * 2^LLR_SHIFT / 16`` with ``c^2 = 3 / (2 (M - 1))`` (1 for
BPSK), rounded half up and saturated to +-127.

The scale is the product of the SINR mantissa and a 16-bit mantissa of
``c^2`` cut to 16 bits, with the exponents folded into one right shift. The
cut and the constant are accurate to about 2^-14 relative, so a soft bit
differs from the exact value only where that value lies within 0.02 of a
rounding boundary. Bit 0 of a tone is the first axis bit of I, then the
rest of I, then Q. HDR is one BPSK stream, DATA uses the modulation and
``n_ss`` of its context entry, and unused bits and streams are zero.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``i_eq``
     - in
     - ``eq_t``
     - corrected data tones
   * - ``i_ctx``
     - in
     - ``ctx_table_t``
     - modulation and ``n_ss``, drop check
   * - ``i_llr_shift``
     - in
     - 4 bits
     - soft-bit scale, 4 gives the max-log value itself
   * - ``o_llr``
     - out
     - ``llr_rec_t``
     - ``n_bits`` per stream, ``llr[stream][bit]``
   * - ``o_sat_valid``, ``o_sat_ppdu``, ``o_sat_count``
     - out
     - 1, 8, 6 bits
     - saturated soft bits of the tone over all active streams

Debug tap
---------

Beside the demapper, the pilot tracker's ``o_eq`` feeds ``ane_dbg_tap``,
one register stage in front of the debug tap ports of the interface page.
For every valid tone it loads the corrected streams, the tone, ``dsym``,
the PPDU number and the kind (cut to three bits) into ``dbg_t``, and one
cycle later it raises ``o_valid`` if ``i_en`` (``CTRL.DBG_EN``) was set.
The data register loads whether the tap is enabled or not and has no
reset. The valid register is reset. The tap is a module of its own so
that its 161 registers are laid out as a unit (``make pnr
PNR_UNIT=ane_dbg_tap``), since the top holds only instances and wiring.
``a_quiet_after_reset`` checks that no tone is shown in the cycle after a
reset cycle, and ``a_shown_when_enabled`` that a valid tone reaches the
outputs one cycle later, shown exactly when it came with ``i_en`` set.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``i_en``
     - in
     - 1 bit
     - ``CTRL.DBG_EN``
   * - ``i_eq``
     - in
     - ``eq_t``
     - corrected data tones of the pilot tracker
   * - ``o_valid``
     - out
     - 1 bit
     - ``o_dbg_valid`` of the block
   * - ``o_data``
     - out
     - ``dbg_t``
     - ``o_dbg_data`` of the block

The tap has no unit testbench. The top-level tests read every shown tone,
check the tone order and compare the tap's EVM with the model.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
     - Last result
   * - ``make test-demapper``
     - 4800 tones (HDR and all seven modulations, random and edge inputs,
       random SINR and ``LLR_SHIFT``, one tone in four dropped) against a
       brute-force NumPy max-log over all levels. Soft bits must match
       exactly, or within 1 where the exact value is within 0.02 of a
       rounding boundary. Saturation counts are checked.
     - pass, 3198 tones, 153501 soft bits exact, 3 within 1
   * - ``make test-detector``
     - 3000 tones with random bins, weight rows and exponents, including
       full-scale and saturating cases, against exact integer NumPy
       products, with a weight-store model at the fixed latency that checks
       each read's bank and tone.
     - pass, 2378 tones, 14268 checks, exact
   * - ``make test-tracker``
     - Fourteen PPDUs at 512, 1024 and 2048 points, 1 to 4 streams, BPSK to
       4096-QAM, HDR and DATA symbols with a random prior, residual phase
       (+-pi) and residual slope (up to two samples of timing), and random
       gaps. Six PPDUs have every stream near 38 dB. Two have data symbols
       with unequal streams (36, -3, 12 and -13 dB, and -2, 39, -1 dB), as
       past the channel's rank, where the weakest stream is often more than
       15 octaves below the best and three pilots of stream 0 have zero SINR.
       Three have faded pilots (10 of 32, 20 of 64 and 5 of 16), on which
       every stream lies 4 to 12 dB below its noise, while the other tones
       are near 27 to 35 dB. Every tone's SINR lies within 3 dB of its
       stream's level and matches its noise. The NumPy model follows the
       specification's pilot-tracking steps in floating point, with the
       design's two weighting steps, and every corrected tone must lie
       within 8 + 0.008 ``|x|`` of it. Three PPDUs (512, 1024 and 2048
       points, 1 to 4 streams) have the update on, so their DATA symbols
       carry the pilots again in the data pass. Every tone of a DATA
       symbol's data pass must come out on ``o_upd`` in order, with the
       same bounds on its streams, its pilot flag and index, and its angle
       within 125 (of ``2^16``, 0.012 rad) of the model's, and every DATA
       tone on ``o_eq`` must be on ``o_upd`` in the same cycle. It takes
       about 10 seconds.
     - pass, 45936 tones on ``o_eq`` and 32256 on ``o_upd``, 423216 checks,
       largest error 7.5 LSB, largest angle error 6.8

The tracker's model in ``dv/unit/tracker/gen.py`` follows the same steps in
floating point. Its estimate lies within 0.012 rad of the applied residual
phase and slope at the band edge on every symbol of the test. With equal
stream weights the same model is up to 0.50 rad off on the two PPDUs of
unequal streams. With the weights of release 1.0, relative within each
pilot, it is up to 6.3 rad off on the faded-pilot PPDUs, and the test
fails unless that error is at least four times the model's own. The
release 1.0 tracker, run as a copy on the same vectors, fails 29454 of
178640 checks, all on the faded-pilot PPDUs and on one PPDU of unequal
streams, where pilots with a zero SINR on stream 0 had their weaker streams
raised to full weight. On the earlier eight-PPDU vectors a copy without
any weights failed 13566 of 122960 checks.

Equalized-symbol EVM
--------------------

The top-level tests compare the EVM of the corrected data tones on the debug
tap with the double-precision model on the same samples. With the slope from
neighbouring pilots only, the tracker cost 0.5 to 1.8 dB there, because its
slope error grows with the tone and at 1024 points it dominated the error.
Run in the model on its own, that estimator gives the same loss (0.47, 0.95
and 1.84 dB on the cases of ``make test-top_bpsk_80``,
``make test-top_mixed_80`` and ``make test-top_mixed_160``), and the two-step slope gave 0.10,
0.02 and 0.02 dB before the streams were weighted by their SINR. Measured
again with the weighting by ``make study-tracker``, against a data-aided
fit of phase and slope per symbol, the same cases give 0.34, 0.19 and
0.20 dB, and the accuracy target's 4x4 conditions give 0.03 dB, all with
the weights of release 1.0 in the model. The two measurements differ in
their reference, so they are not a like-for-like comparison. Once the tracker is out of the way, a per-symbol fit of
phase and slope leaves the design within -49 dB of the model's equalized
points at 80 MHz. That comparison was made before the model took over the
estimator's 1/4, 1/2, 1/4 smoothing, which then accounted for about 0.05 dB
of the difference.

The tap EVM of every top-level test, with the model's EVM and the limit,
is on the accuracy page.

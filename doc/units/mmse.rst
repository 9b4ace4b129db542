MMSE weights
============

The weight pipeline turns the estimator's channel records into equalizer
weights and SINR per tone, one tone per cycle and lane with a fixed latency
and no stall input. It has four parts: the Gram unit (``ane_gram``) forms
``P = H^H H + sigma^2 I``, the Hermitian inverter (``ane_herm_inv``) inverts
it by 2x2 blocks, the weight former (``ane_wform``) builds the unbiased
weights on the Q8 grid, and the weight store (``ane_wstore``) keeps them in
two banks for the detector. The Gram unit, the inverter and the weight
former make up one lane, and there are two identical lanes, lane 0 for the
even tones and lane 1 for the odd tones of each pair that the estimator puts
out. The store and the SINR report (``ane_wform_rpt``) take both lanes. Each
tone carries its own block exponent from the Gram unit to the store, so a
channel at any level from a few LSB to full scale is handled alike. Beside
the lanes, the H store (``ane_hstore``) keeps the channel estimate of every
occupied tone of the present PPDU for the decision-directed update.

The structure follows the fully pipelined MMSE detector of *Design of Over
Giga-bit Wireless LSI Systems* (slides "MMSE Detection", "Circuit Structure
of MMSE Detector", "Matrix Operations" and "Matrix Inversion (1)" and "(2)"):
Gram matrix with noise regularization, inversion by 2x2 submatrices with
conjugate symmetry, and block floating point around the inverter. Its word
lengths and 80 MHz numerology were not taken over.

Operation
---------

A pass is a run of ``hrec_t`` records from the estimator, first to last. The
header pass has one stream and no regularization, and the MIMO pass has
``n_ss`` streams and ``sigma^2`` on every record. A midamble pass (``pass``
2) is a MIMO pass computed from a midamble, and every unit of the lanes
treats it exactly as the MIMO pass. The bank is ``ppdu[0]``, so a midamble
pass rewrites the weights of its own PPDU in place.

With the decision-directed channel update on, the lanes also take refresh
records (``pass`` 3, ``PASS_REFRESH``), one tone at a time, in the lane of
the tone's parity. A refresh record carries the updated ``H`` of one tone
with its PPDU's ``n_ss`` and ``sigma^2``, and ``first`` and ``last`` clear.
The lanes treat it as a tone of a MIMO pass, and the store writes its
weights and SINR over the tone's word in the PPDU's bank. The lane input
mux (``ane_lane_mux``) gives each lane the estimator's record or the
refresh record of its parity. Training passes and refresh records never
come in one cycle, because the symbol buffer starts a training read only
when no refresh tone is in flight, and the mux asserts it
(``a_one_source``).

**Gram and scale-in.** We mask the streams above ``n_ss`` and sum the ten
unique entries at full precision with 8 fraction bits. Noise is added to the
active diagonal only. The sixteen real values are then shifted together so
that the largest fills 24 bits, and the shift goes into the exponent. Every
normalizer of the lanes (``ane_mmse_norm``) works this way, saturates the
exponent it puts out and gives an all-zero group the lowest exponent, -2048.
Every other sum of exponents that can leave the 12-bit range also
saturates (``exp_add`` and ``exp_sat`` in ``ane_mmse_pkg``), and alignment
shifts are taken as exact differences two bits wider (``exp_diff``), so a
block at -2048 is shifted out instead of wrapping round to a large value.

**Inverter.** With ``P = [A B; B^H D]`` in 2x2 blocks we compute

* ``C = adj(A) B`` and ``det(A)``,
* ``E = D - B^H C / det(A)``, the Schur complement,
* ``K = C adj(E)`` and ``L = K C^H``,
* ``X11 = adj(E) / det(E)``, ``X01 = -K / (det(A) det(E))`` and
  ``X00 = adj(A) / det(A) + L / (det(A)^2 det(E))``.

Only the upper triangle of each Hermitian block is formed. The two
reciprocals go through ``ane_recip`` (24-bit mantissa), which flags a zero
input. Either flag marks ``P`` as singular, and the inverter then puts out
``P^-1`` as all zeros with the exponent -2048. No regular ``P`` gives an
all-zero diagonal, because the largest entry of a positive definite inverse
lies on its diagonal and the output is normalized to it. On the header pass
``A`` is ``diag(|h|^2, 2^22)`` after padding, so a zero estimate gives a zero
``det(A)``. Every intermediate
matrix is renormalized to its own exponent, so no stage loses headroom on an
ill-conditioned tone. At the end the three output blocks are aligned to the
largest exponent (scale-out). Streams above ``n_ss`` are padded with the
identity at ``2^22``, which is the scale that the normalized matrix already
has, so padding never changes the conditioning of the active part.

**Weight former.** ``H`` is delayed to meet ``P^-1`` in a 128-deep 1R1W
RAM. The RAM is built as one wrapper per macro column (64 bits, nine columns
a lane), each with its own write pointer and a read pointer that runs
``GRAM_LAT + INV_LAT - 1`` entries behind it, so no address net drives more
than one macro. The pointers run freely, but a column is written only in a
cycle that brings a tone (``i_hrec.valid``) and read only in the cycle that
tone is due, ``GRAM_LAT + INV_LAT - 1`` cycles later, from a shift register
of the valid bit whose last stage is copied into each column. Between passes
the macros are not enabled at all. For stream ``i`` we form
``b = s [P^-1]_ii`` with ``s = sigma^2`` on the MIMO pass and ``s = 1`` on
the header pass, and ``c = 1 - b`` on a 30-bit grid (``c = 1`` on the header
pass). The weight row is ``G_i = q c^-1 [P^-1 H^H]_i`` and the SINR is
``c / b``, both from reciprocals, with ``q = 256 sqrt(2 (M - 1) / 3)`` for the
PPDU's modulation (256 on the header pass). On the MIMO pass this gives the
unbiased MMSE weight and ``1 / (sigma^2 [P^-1]_ii) - 1``. On the header pass
it gives ``256 h^H / |h|^2`` and ``|h|^2``. A ``P^-1`` with an all-zero
diagonal is read as singular, and every active stream of the tone gets SINR 0
and a zero weight row with exponent -32. A ``b`` of zero on a regular ``P``
(``sigma^2`` of zero, or a diagonal entry lost below the block's 24 bits)
takes the reciprocal's zero flag to the largest SINR. On the MIMO pass ``c``
is kept at or above ``2^-30``, so a stream with a zero column gets a zero
row (``P^-1 H^H`` is zero) and an SINR near 0, set by the error of ``b``. The header pass's noise variance
arrives only on its last record, so we send ``1 / sigma^2`` with that record
and the store multiplies the SINR by it at every read of the bank.

**Store.** Each bank has an even-tone half and an odd-tone half, each a
one-port RAM of 960 words of ``wrec_t``, so both lanes write in the same
cycle and the detector reads the half given by its tone's parity. Counting
the tones from ``-961`` up, with the DC gap left out (``c = k + 961`` for
negative tones and ``c = k + 958`` for positive ones), tone ``k`` is at word
``c / 2`` (rounded down) of its half (``tone_word`` in ``ane_mmse_pkg``). The
pair ``(-961, -960)`` is at word 0 and the pair ``(2, 3)`` at word 480. A
write has priority over a read of the same half, which never happens in
normal operation (see below). Refresh writes land in a bank while its
own PPDU's data symbols are read from it. They keep off the reads by the
parity rule of the specification: the reader issues tone ``k`` in a cycle
of parity ``k mod 2``, and the refresh write of tone ``k`` comes 347 cycles
after its weight read, so it always lands in a cycle of the other parity
from every read of its half. A midamble pass is written over the bank in
place. This is safe because the symbol buffer reads one symbol at a time:
the data symbol before the midamble has been read completely before the MID
symbols are read, and the data symbol after it waits at the read gate for
the bank's midamble count.

**Report.** ``ane_wform_rpt`` puts the SINR of every MIMO-pass tone of both
lanes on a fixed grid with 8 fraction bits, adds the two lanes, and sums the
pairs with a tone count. At the last pair it multiplies the sums by the
reciprocal of the count, which gives exactly the mean that one lane over
all tones would give. The streams above ``n_ss`` of the PPDU's context entry
read as zero. Midamble passes and refresh records are left out, so the
report's SNR stays that of the MIMO pass.

**H store.** The store has one bank with an even-tone and an odd-tone half
of 960 words, placed as in the weight store, and each word holds the 16
complex entries of one tone (``hmat_t``, ``H[rx][stream]``, 512 bits). It
takes the estimator's two lanes, the same ``hrec_lanes_t`` records that feed
the Gram units. Records of the MIMO pass and of every midamble pass are
registered and written in the next cycle, the even tone into the even half
and the odd tone into the odd half. The channel update's write-backs come
on their own port (``i_refresh``, a record of pass ``PASS_REFRESH``, one
tone) and are written one cycle later into the half of the tone's parity,
13 cycles after the update read the word, so a write-back never meets a
read of its half. The header pass is not kept, since it
has one stream. A read names a pair word and one or both halves
(``hrd_t``), and the words come out two cycles later (``HSTORE_RD_LAT``)
with a valid bit per half (``hwords_t``). A read therefore sees a record
presented two or more cycles before it. One bank is enough because the next
PPDU's MIMO pass is read after the present PPDU's last data symbol, whose
update is skipped. The H of a pass is in the store 65 cycles before its
weight flag rises, so it is always there before the first data read that
the pass lets through.

Each half is a one-port RAM of 960 x 512 bits. The wrapper's option
``SHALLOW_TILES`` builds it from four rows of two 256x256 macros (8 macros a
half, 94 % of their bits used) instead of 14 columns of 2048x39 macros
(44 % used), which takes less than half the macro area (22,300 against
47,400 square micrometres a half). Only the row addressed is enabled.

A write and a read of one half in one cycle cannot both be served. The
write is done and the read of that half is lost: its valid bit stays low
and its word keeps the previous value, while a read of the other half in
the same cycle goes on. The update must keep the two apart by the parity
rule (its read and its write-back of a tone sit at a fixed odd distance, and
tones are read in cycles of their own parity), and training passes run when
no update is in flight. ``a_no_read_under_write`` checks it for every
write, and ``a_refresh_clear_of_read`` for the write-backs alone.

Records
-------

The records between the four modules are in ``ane_mmse_pkg``.

.. list-table::
   :header-rows: 1

   * - Record
     - Fields
     - Meaning
   * - ``mside_t``
     - valid, pass, first, last, ppdu, n_ss_m1, tone, sigma2
     - the tone's side information, carried along
   * - ``herm_t``
     - side, exp (12-bit signed), diag[4], off[6] (24-bit I and Q)
     - upper triangle of a Hermitian matrix, value ``entry * 2^exp``, off
       order 01, 02, 03, 12, 13, 23. Gram to inverter it is ``P`` in units of
       LSB^2 of ``H``, inverter to weight former ``P^-1``, all zeros with
       ``exp`` -2048 for a singular ``P``
   * - ``wwr_t``
     - valid, pass, first, last, bank, ppdu, tone, w (``wrec_t``), sinr_scale
     - weight write, sinr_scale is ``1 / sigma^2`` on the header pass's last
       record and one otherwise
   * - ``wwr_lanes_t``
     - ``wwr_t`` per lane
     - both lanes' writes of one pair, in the same cycle
   * - ``hmat_t``
     - ``hrow_t [4]``
     - ``H`` of one tone, one H store word
   * - ``hrd_t``
     - valid[2], word (10 bits)
     - H store read: pair word, valid[0] for the even half and valid[1] for
       the odd half
   * - ``hwords_t``
     - valid[2], h[2] (``hmat_t``)
     - H store words, ``HSTORE_RD_LAT`` cycles after the read

Ports
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Port
     - Type
     - Notes
   * - ``ane_gram``
     - ``i_hrec``, ``o_p``
     - ``hrec_t``, ``herm_t``
     - also ``i_clk``, ``i_rst_n``
   * - ``ane_herm_inv``
     - ``i_p``, ``o_pinv``
     - ``herm_t``, ``herm_t``
     -
   * - ``ane_wform``
     - ``i_hrec``, ``i_pinv``, ``i_ctx``, ``o_wwr``
     - ``hrec_t``, ``herm_t``, ``ctx_table_t``, ``wwr_t``
     - ``i_hrec`` is the same record that feeds the Gram unit
   * - ``ane_wstore``
     - ``i_ctx``, ``i_wwr``, ``i_wrd``, ``o_wrec``, ``o_wflag``
     - ``ctx_table_t``, ``wwr_lanes_t``, ``wrd_t``, ``wrec_t``, ``wflag_t``
     - ``i_ctx`` only clears the flags, ``wwr.ppdu`` only feeds an assertion
   * - ``ane_wform_rpt``
     - ``i_wwr``, ``i_ctx``, ``o_sinr_rpt``
     - ``wwr_lanes_t``, ``ctx_table_t``, ``sinr_rpt_t``
     - one instance at the top, ``i_ctx`` gives ``n_ss``
   * - ``ane_hstore``
     - ``i_hrec``, ``i_refresh``, ``i_hrd``, ``o_hwords``
     - ``hrec_lanes_t``, ``hrec_t``, ``hrd_t``, ``hwords_t``
     - one instance at the top, ``i_hrec`` is the estimator's ``o_hrec``,
       ``i_refresh`` the updater's write-back
   * - ``ane_lane_mux``
     - ``i_hrec``, ``i_refresh``, ``o_hrec``
     - ``hrec_lanes_t``, ``hrec_t``, ``hrec_lanes_t``
     - one instance at the top, combinational, ``o_hrec`` feeds both lanes

Conventions at the outputs
--------------------------

* ``hrec.h`` is taken at the scale of the FFT bins, so that ``y = H s + n``
  with ``s`` of unit mean power, and ``sigma2`` is the noise per receive
  antenna in LSB^2 of the same scale.
* Weights: ``G[i][r] = g[i][r] * 2^(exp[i] - 15)`` with ``exp[i]`` read as a
  signed 6-bit value, so ``x_i = sum_r G[i][r] y_r`` is on the Q8 grid. Note
  that an element of the packed ``exp`` array is unsigned in SystemVerilog,
  so the reader must apply ``$signed``. Rows of unused streams are zero with
  exponent zero. An exponent beyond 31 is clamped, and a row below -32 is
  written as zero.
* SINR is linear, in the specification's mini-float. Values past the format
  saturate to the largest value, and values below it read as zero.
* ``o_sinr_rpt`` pulses once per MIMO pass, 14 cycles after the last pair is
  written, with the plain mean of the per-tone SINR over all tones of the
  pass for each active stream. A midamble pass gives no pulse.
* Flags: a first record of a header or MIMO pass on bank ``b`` clears
  ``mimo_done[b]`` and ``mid_done[b]``, and a header pass also clears
  ``hdr_done[b]``. A first record of a midamble pass clears neither. A last
  record sets the pass's flag, or adds one to ``mid_done[b]`` for a midamble
  pass, once both lanes have written their last record since the bank's
  latest first record. The lanes run in step, so both last records come in
  one cycle and the count steps once. A flag is set in the same cycle that
  the last pair is written, so a read started on the next cycle sees every
  tone of the pass. Every flag of bank ``b`` and its count are also cleared
  in the cycle after context entry ``b`` is given to a new PPDU (valid rises
  or its PPDU number changes). The flags therefore never belong to the PPDU
  two back, whatever the timing of the new PPDU's passes, and
  ``a_flags_cleared_on_reassign`` checks it. A PPDU has at most 31
  midambles, which the five-bit count holds.
* Records whose context entry is not valid, holds another PPDU or is aborted
  are dropped before the store, so an aborted pass leaves its flag clear.

Timing
------

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Gram, ``i_hrec`` to ``o_p``
     - 5 (``GRAM_LAT``)
   * - Inverter, ``i_p`` to ``o_pinv``
     - 41 (``INV_LAT``)
   * - Weight former, ``i_pinv`` to ``o_wwr``
     - 18 (``WFORM_LAT``)
   * - Write into the store
     - 1
   * - Read, ``i_wrd`` to ``o_wrec``
     - 3 (``WSTORE_RD_LAT``)
   * - H store, ``i_hrec`` or ``i_refresh`` to its write
     - 1
   * - H store read, ``i_hrd`` to ``o_hwords``
     - 2 (``HSTORE_RD_LAT``)

A tone's weight can be read 65 cycles after its ``hrec`` record, and the
pass flag rises 65 cycles after the pass's last record. The latencies follow
from ``RECIP_LAT`` (8 cycles, the common reciprocal at a 24-bit mantissa) and
``NORM_LAT`` (2), and the modules check them against the package at
elaboration. Every multiplier has its own register stage. The sums of
50-bit products in ``C``, ``B^H C``, ``K`` and ``L`` add two terms a stage,
because sums of three and four terms met the clock by a few picoseconds or
missed it in synthesis of the block. The first difference of ``C`` and of
``K`` is also split at bit 25, which gives a stage for the low half and its
borrow (``inv_diff_low``) and one for the high half (``inv_diff_high``).
As one 50-bit subtraction, that of ``K`` missed the synthesis estimate of the
block by 7 ps and that of ``C`` the estimate of ``ane_herm_inv`` alone by 5
ps. ``C`` is therefore ready two cycles after ``det(A)`` (stage
``INV_ST_C``), and ``K`` four cycles after ``E`` before its normalization.
All these sums use cycles in which their results used to wait for a
reciprocal, so ``INV_LAT`` is unchanged. The two determinants still add
three terms in one stage, because both lie on the path that sets
``INV_LAT``. In the weight former, each product of a ``G0`` entry with the
row scale ``k`` is formed as two half products, one for each 12-bit half of
``k``'s mantissa, which are added in the next stage. As one 24 x 25 product
it missed the synthesis estimate of the block by up to 5 ps, so
``WFORM_LAT`` is 18.

Assertions
----------

The store asserts that a bank is never read while a pass of either lane is
writing it, which is the form of "never written for one PPDU while read for
another" that its ports can see, that a midamble write never meets a data
read of its bank (``a_mid_write_no_read``), that writes and reads stay
within the occupied tones, that lane 0 writes only even tones and lane 1
only odd ones, that the two lanes run in step, that a flag rises and the
midamble count steps only once both lanes have ended their pass, that a
midamble pass leaves the header and MIMO flags alone, and that the count
never wraps. With refresh writes the bank rule reads: while a bank is read,
no pass may write it, and only a refresh write may land in it, never on the
half being read (``a_refresh_clear_of_read``). A refresh write must go to
the bank of a live PPDU that owns its context entry, outside any pass, with
``first`` and ``last`` clear (``a_refresh_own_bank``), one tone at a time
and never in a cycle with a pass write. The H store asserts that a read
never meets a write on one half, the read latency, the lanes' parity and
the tone range, and that a write-back comes alone and within the occupied
tones.

The proof ``wstore`` (``make formal-wstore``) shows the ping-pong rule and
the flag and count rules for both lanes driven independently. It also
models the symbol buffer's reader: each PPDU goes through training phases
(the header pass, the MIMO pass, then up to 31 midambles), in each of which
the two lanes send one pass of that kind in step, and each is followed by a
data phase that starts only when the read gate sees the pass's flag or
count. Under that model the proof shows that a bank is written within its
own PPDU only in a training phase, and that a data read never meets a write
or an open pass of its bank, midamble writes included. The harness keeps
the age of each lane's first, last and latest record of the phase, so that
its invariants tie every record in the weight former's pipeline to the
reader's state. Logic that reaches no assertion (the weight and detector
data paths) is cut away before the proof, and every assertion, invariants
included, is shown to hold one cycle after any state in which they all
hold.

The weight former asserts that the delayed ``H`` carries the tone of the
``P^-1`` that meets it, and that each H delay column is read only while a
tone is in flight, with its ``P^-1`` in the next cycle
(``a_h_read_in_flight``). Its write enable is the incoming tone's valid
itself.
The inverter and weight former check the latency of every reciprocal.

Verification
------------

``make test-inverter`` drives 1950 matrices straight into the inverter, 150
in each of twelve classes and 50 in each of three edge classes, and checks
the residual ``max |P P^-1 - I|`` over the active streams and the error
against the double-precision inverse (relative to its largest entry), each
against a bound per class. The inputs are scaled to 24 bits as the Gram unit
does. The twelve classes, their bounds and the measured residuals are on the
accuracy page. The edge classes are a zero ``P`` of one stream at the
exponent -2048 and a rank-1 ``P`` of two streams with no noise, whose
inverse must be all zeros, and ``P`` of one LSB per stream with no noise,
which must invert within ``2^-16``. Every class passes.

``make test-mmse`` builds the block as the top level does: two lanes of
Gram unit, inverter and weight former in ``g_lane``, then the weight store
and the SINR report. ``gen.py`` writes the records as tone pairs, lane 0 the
even tone and lane 1 the odd one, for eight PPDUs. Six have the 480 tones of
512 points, from 4 streams of 4096-QAM at 40 dB with an amplitude of
2000 LSB and 2 streams of 16-QAM near full scale at 30 dB down to 3 streams
of QPSK with ``H`` of a few LSB and 1 stream of BPSK at 20 dB. The other two
(4 streams of 256-QAM at 35 dB and 2 streams of 64-QAM at 30 dB) fill both
banks with the 1920 tones of 2048 points. Every seventh tone of the
4-stream PPDUs has a dead antenna and every eleventh tone of the
multi-stream PPDUs has two equal columns. Each PPDU runs a header pass and
a MIMO pass, and five of them then run one or two midamble passes on new
channels (seven in all, three of them at 2048 points, with 1, 2 and 4
streams), which the generator draws from a random stream of their own so
that the other passes keep their values. After each pass the testbench
waits for the flag or the count and reads every tone back through the
store, the MIMO and midamble passes in a stride of 7 tones so that the reads
do not follow the write order. A midamble pass must leave the header and
MIMO flags set, keep the count one short during the pass, step it by
exactly one, and rewrite every weight of the bank. After each MIMO or
midamble pass the other bank is read again and must still hold the latest
weights of its PPDU. A header pass must find the flags and the count of a
bank cleared by its new PPDU, after PPDU 0 left a count of two in bank 0.
PPDU 0 (512 points) and PPDU 4 (2048 points) then get a refresh pass of
the channel update: every tone once with a new channel, one tone a cycle
in the lane of its parity, with ``first`` and ``last`` clear. Every weight
write, refresh or not, must come ``LANE_LAT`` (64) cycles after its record,
a refresh must leave the flags and the count as they were and give no
report pulse, and the bank is read back as after a pass.
The model is a double-precision MMSE written from the specification. In
every pass of PPDUs 0, 2 and 7, tone -221 has a zero ``H`` and tone -220 one
LSB on antenna ``s`` of stream ``s``. On the header pass the zero tone's
``P`` is singular, so its inverse must be zero, its SINR exactly 0 and its
row zero. On the other passes the zero tone's row must be zero and its SINR
within the specification's bound (at most 2.2e-8 was seen). Both tones are left out of the
EVM. The Gram reference adds ``sigma^2`` on the unit's grid of 8 fraction
bits, as the unit does, because ``sigma^2`` alone is the largest entry of a
zero tone's ``P``.

The test also checks the Gram output and the residual ``|P P^-1 - I|`` of
each lane against the bound of its conditioning class, that each lane
carries only its own tones, and the flag timing. A pass flag must stay
clear during the pass and rise (the count step) one cycle after the later
lane's last write, 65 cycles after the last record, so that a read in the
next cycle sees every tone. The SINR report must pulse once per MIMO pass
and never for a midamble pass.

.. list-table::
   :header-rows: 1

   * - Tones
     - Bound on weights (of the row's largest)
     - Worst weight error
     - Bound on SINR
     - Worst SINR error
   * - header pass
     - 2^-8
     - 4.1e-5
     - 2^-7
     - 8.3e-4
   * - MIMO pass, i.i.d.
     - 2^-8
     - 1.5e-3
     - 2^-7
     - 1.6e-3
   * - MIMO pass, dead antenna or equal columns
     - 2^-5
     - 1.0e-2
     - 2^-4
     - 1.0e-2
   * - midamble pass, i.i.d.
     - 2^-8
     - 5.8e-4
     - 2^-7
     - 6.5e-4
   * - midamble pass, dead antenna or equal columns
     - 2^-5
     - 1.8e-2
     - 2^-4
     - 1.8e-2
   * - refresh, i.i.d.
     - 2^-8
     - 5.7e-4
     - 2^-7
     - 7.0e-4
   * - refresh, dead antenna or equal columns
     - 2^-5
     - 1.2e-2
     - 2^-4
     - 1.0e-2

The equalized-symbol EVM on the i.i.d. tones (design weights against the
model's weights, same received vectors) was at most 0.002 dB worse than the
model in every pass, against the 0.5 dB budget. The worst Gram error was
2.9e-5 of the largest diagonal, and the worst residual 2^-9.8 on i.i.d.
tones and 2^-8.2 on tones with a dead antenna or equal columns, with no
tone over its bound. The test also checks the report pulse and its mean
SINR over both lanes (within 2^-6), and that rows of unused streams are
zero. ``make test-mmse`` passes with 328,964 checks and 2,400 refresh
writes in about 25 seconds,
and ``make test-inverter`` in about two seconds. The inverter test also
sends its matrices as header, MIMO and midamble passes in turn and checks
that the side information, the pass included, comes out unchanged.

``make test-hstore`` drives the H store alone with the testbench's own
record of every word written, and places tones by the rule of the
specification, written again in the testbench. At 2048 points a MIMO pass
goes in back to back and a midamble pass with idle cycles, in which words
of pairs already written are read, the pair just written among them. Every
word is then read back in a random order, and then tone by tone in
ascending order, each read naming only its tone's half, as the update will
read. A header pass follows and must
change nothing. At 512 points a MIMO and a midamble pass go over the same
words, and the tones outside the band must keep the 2048-point midamble's
H. After each pass the test requires that the band edges (``+-k_max`` and
``+-(k_max - 1)``) and the pairs beside DC (``+-2``, ``+-3``) were read back,
and at 512 points also ``+-242`` and ``+-961``. Every answer must come
exactly ``HSTORE_RD_LAT`` cycles after its read. Last, a read is made to
meet a write on the even half (with the assertion held off): the even
word must be lost, the odd one read, and the write must land at its own
word. The channel update is then played twice over the 512-point band:
tone ``k`` read in a cycle of parity ``k mod 2``, in ascending order with
a bubble where two tones of one parity meet, and its write-back presented
so that it lands 13 cycles after the read, with one tone in five skipped
in the first round. Every word is read back after it. In every cycle the
test also compares the write stage's refresh mark, a flag inside the store
that only the assertion against a read under a refresh write uses, with
the refreshes it presented one cycle before. The test passes with 29,973
checks, 15,883 words compared and 864 write-backs, in about a second. Four planted faults on a copy (a wrong word for the top
tones, the header pass kept, the read address winning the port, a lost read
reported valid) each failed it.

Known limits
------------

* A read of a bank in the same cycle as a write to it returns stale data,
  and the assertion flags it.
* The slang run with every warning enabled still reports sign-comparison
  and sign-conversion notes on loop indices in these files.

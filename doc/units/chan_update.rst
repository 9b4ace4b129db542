Channel updater
===============

The channel updater (``ane_chan_update``) makes the decision-directed update
of the specification's section of that name. It takes one tone of a data
symbol's data pass per cycle from the pilot tracker, meets it with the
tone's received bins and its ``H`` from the H store, and puts out a refresh
record with the new ``H`` a fixed 26 cycles later. It has no stall input and
no state that spans tones, apart from the bin delay line and the noise
variance kept per context entry.

Operation
---------

The drop check, the gate and the pilot signs are worked out from the
incoming tone and its context entry before the input register. The next
stage slices each active stream to its levels, or takes the pilot values on
a pilot tone, and picks the unit-power factor ``c = C_MAN 2^-C_EXP``. From
here on we work with the integer levels and apply ``c`` once, as a 16-bit
mantissa product, so ``H x`` and the step keep the exact values that the
specification writes down.

The bins of the tone come out of the delay line in the cycle after the tone
arrives, together with the input register, and go through one rotating
CORDIC (``ane_cordic_rot``, 16 iterations, 19 cycles) per antenna with the
tracker's phase. The H store read is issued so that the word arrives four
cycles before the rotators finish, which is the time ``H x`` needs:

* the 64 products of ``H`` with the levels (16 x 7 bits),
* two adder stages to the sum over the streams ``P_r``,
* the product with ``C_MAN`` (26 x 16 bits).

The error stage shifts ``c P_r`` by ``C_EXP - 1`` and forms
``e = (2 y' - t) >> 1``, which is ``y' - round(c P_r)`` without an adder of
its own for the rounding. The step then takes ``c e_r`` (21 x 16 bits),
the 64 products with the conjugate levels (37 x 7 bits), their sums, and a
shift by ``C_EXP + mu - 1``. The last stage adds ``2 H`` and one as a carry
in, halves the sum and saturates it to 16 bits, which rounds the step half
up with no further adder. ``H`` waits for this stage in a nine-deep register
line. A skipped tone or a tone of a symbol without update leaves with ``H``
as read.

The noise variance of the refresh record comes from the estimator's lane 0
records. The updater keeps the ``sigma2`` of the latest MIMO or midamble
record per context entry and reads it at the output, where it has long been
settled for any data symbol.

.. list-table:: Pipeline, by cycle after the tone is on ``i_upd``
   :header-rows: 1

   * - Cycle
     - Stage
   * - 0
     - drop check, gate compare and pilot signs, delay line read
   * - 1
     - input register, bins out of the delay line into the rotators
   * - 2
     - levels, unit-power factor and the two shift amounts
   * - 14
     - H store read on ``o_hrd``
   * - 16
     - H store word on ``i_hwords``
   * - 17 to 19
     - ``H`` times the levels, pair sums, ``P_r``
   * - 20
     - ``P_r`` times ``C_MAN``, ``y'`` out of the rotators
   * - 21
     - error ``e_r``
   * - 22 to 25
     - ``e_r`` times ``C_MAN``, times the conjugate levels, sums, shift
   * - 26
     - new ``H``, refresh record, write pointer and skip pulse

Every multiplier has a stage of its own. The loop from the H store read to
the write-back into the store's RAM is 13 cycles (``TRACK_HLOOP_LAT``),
with the store's write one cycle after the record.

Refresh loop
------------

A small module beside the updater (``ane_refresh_loop``) connects its
records to the rest of the block. It turns a record without ``skip`` into an
``hrec_t`` of pass ``PASS_REFRESH`` for the H store (``o_hwrite``, as it
comes) and for the MMSE lanes (``o_refresh``). With the lane's 64 cycles
the loop from the detector's weight read to the refresh write is 347
cycles, an odd number. Were the lane's latency odd, a register in front of
the lanes (``TRACK_LANE_REG``) would keep the loop odd. The module also
delays the updater's pointer by ``TRACK_WR_LAT`` (64) cycles, so the
reader's pointer passes a tone only once its weight write has landed, and
forms the reader's ``i_refresh_busy``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``i_ctx``, ``i_track``
     - in
     - ``ctx_table_t``, ``track_table_t``
     - update-on DATA tones, and the life of the pointer's PPDU
   * - ``i_ytone``
     - in
     - ``ytone_t``
     - the reader's tones
   * - ``i_href``, ``i_wptr``, ``i_upd_busy``
     - in
     - ``href_t``, ``refresh_ptr_t``, 1
     - the updater's record, pointer and ``o_busy``
   * - ``o_hwrite``
     - out
     - ``hrec_t``
     - write-back into the H store, in the record's cycle
   * - ``o_refresh``
     - out
     - ``hrec_t``
     - record into the lane of the tone's parity, in the same cycle (one
       cycle later where the lane's latency is odd)
   * - ``o_wptr``
     - out
     - ``refresh_ptr_t``
     - pointer of the weight writes, to the reader
   * - ``o_busy``
     - out
     - 1
     - a refresh tone is between the reader's output and its weight write

Busy is high for ``TRACK_Y_DELAY`` cycles after each update-on DATA tone on
``i_ytone``, which covers the detector and the tracker, while the updater
is busy, and for ``TRACK_WR_LAT`` cycles after each record. The delayed
pointer has no reset, so it counts only once its delay line has filled
after reset. It also reads as invalid as soon as its PPDU has left its
context entry, and stays invalid until a record moves it, so that a PPDU
number that comes round after 256 PPDUs never meets a stale pointer.

Memories
--------

The bin delay line is an ``ane_ram_1r1w`` of 512 words, each the four bins
of a tone read (128 bits, ``DELAY_W``), in two macro columns of 128 x 64
register files, eight in all. Both pointers run freely from reset, one
write a cycle for each valid tone on ``i_ytone`` and the read
``Y_DELAY - 1`` words behind.

The tone and the PPDU number, kind and data symbol index of each tone read
(33 bits) serve only the join assertion. They used to share the bins'
words, and synthesis removed that third macro column because no logic
reads it. The equivalence checker then found macros in the RTL with no
partner in the netlist. The tags now go through a second ``ane_ram_1r1w``
of the same depth in the assertion section, which synthesis never sees.
It is written and read with the bins' pointers and enables, so the join
assertion still checks the pointers and the wrapper's read timing. It no
longer reads the bins' own macros, so a fault confined to those macros is
left to the testbench's compare of the new H with the model.

Assertions
----------

The unit checks its input rules (the first tone of a symbol at ``-k_max``
and the last at ``+k_max``, every occupied tone in order in between, the
last tone before the next symbol's first unless the PPDU was aborted, the
parity slots), the join of each tone with its delayed bins, the read
pointer against the write pointer, that each H store word arrives when
expected, the loop latency in both directions, that no read of a half meets
a write-back to that half, one half per read, quiet outputs in reset and
the skip pulse. The package constants are checked at elaboration against
the stage numbers, and the loop latency must be odd. ``Y_DELAY`` must equal
``TRACK_Y_DELAY`` at elaboration, because the refresh loop sizes its busy
window and ``TRACK_WLOOP_LAT`` from that constant. Only the unit testbench
clears ``LOOP_DELAY_CHECK``, to run the delay line at 2 and 512.

Synthesis
---------

``make synth SYN_TOP=ane_chan_update``, with ``RTL_F`` set to a list that
names both ``rtl/ane_ofdmrx.f`` and ``rtl/track/ane_track.f``, gave 111,639 cells (19,939 registers) and the
eight macros, 17,719 square micrometres of cell area. The clock is met by
5 ps in the synthesis estimate, and static timing of the netlist gives a
setup slack of 265 ps at the slow corner and a hold slack of 14 ps at the
fast corner. The latest path runs through the products of ``c e_r`` with
the levels. 811 pins at the slow corner are over the slew limit before
layout.

Verification
------------

``make test-chan_update`` drives the unit from a cycle schedule that its
generator builds from the model of the update, with an H store model at the
read latency, and checks every refresh record, the write pointer, the skip
pulse and the read timing. On the RTL of commit ``0280b74`` the run at the
default delay of 258 cycles passed with 21,307 records, 21,315 H store
reads and 3,128 gate skips in 860,944 checks, and the runs at delays of 2
and 512 cycles with 5,467 and 5,471 records, the largest difference from
the model being 2 LSB in each. Two faults planted in a copy
of the unit (the conjugate of the levels taken the wrong way round, and the
skip pulse raised on tones of a symbol without update) each made it fail.

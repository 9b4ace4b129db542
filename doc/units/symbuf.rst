Symbol buffer
=============

The symbol buffer holds two FFT symbols, one per bank, and reads each of
them out in tone order once the FFT has written all of its bins. Each bank
is split into an even-bin half and an odd-bin half. The FFT delivers bins
``2k`` and ``2k + 1`` together, with ``k`` in bit-reversed order, and both go
to word ``k`` of their halves in the same cycle, so this memory also acts as
the FFT's reorder buffer. Symbols go to the banks alternately (0, 1, 0, 1
from reset), counting only symbols that the FFT actually writes, which is
how the feeder counts them too.

Each half is an ``ane_ram_sp`` of 1024 words of 128 bits (four antennas of
16-bit I and Q), so the buffer has four of them. A bank is written only while
it is free or filling and read only once it is full, so one port per half is
enough.

Bank life cycle
---------------

.. list-table::
   :header-rows: 1

   * - State
     - Entered when
   * - Free
     - reset, or the reader releases the bank
   * - Filling
     - the first pair of a symbol is written
   * - Full
     - the pair marked ``last`` is written

The reader takes the banks in the same alternating order. A full bank is
released in the cycle that its last tone or pair is issued. It is released
at once, unread or part read, when its symbol is dropped: the context entry
of the symbol's PPDU is not valid, holds another PPDU number or is aborted.
The check runs while the symbol waits and on every read.

A release raises ``o_bank_release[b]`` for one cycle, in the cycle after
the release, when the bank already shows free. The buffer itself does not
stall the FFT. The feeder keeps one credit per bank, set by reset and by
that pulse, and starts the feed of a window into bank ``b`` only with
``b``'s credit, which it then clears. So symbol ``k`` is fed only after the
reader of symbol ``k - 2`` has let its bank go, and the window that the FFT
writes while it is flushed never lands on a symbol that is still being read.

Read order
----------

.. list-table::
   :header-rows: 1

   * - Kind
     - Reads, in output order
     - Bins
     - Waits for
     - Output
   * - LTF1
     - pairs ``(k, k + 1)`` for ``k = -k_max - 16, -k_max - 14, ..., k_max + 16``,
       DC included
     - ``k mod N`` and ``(k + 1) mod N``
     - nothing
     - ``o_train``
   * - LTF2, MLTF1 to MLTF4, MID
     - occupied pairs ascending, ``(-k_max, -k_max + 1)`` to ``(-3, -2)``, then
       ``(2, 3)`` to ``(k_max - 1, k_max)``
     - ``(k + 16 shift) mod N`` and the next bin
     - the CFO verdict of the PPDU
     - ``o_train``
   * - HDR
     - one tone a cycle, pilots ascending, then data tones ascending
     - ``(k + 16 shift) mod N``
     - the verdict and ``hdr_done`` of the bank ``ppdu[0]``
     - ``o_ytone``
   * - DATA 0
     - as HDR
     - as HDR
     - the verdict and ``mimo_done`` of the bank ``ppdu[0]``
     - ``o_ytone``
   * - DATA ``j M``, ``j >= 1``
     - as HDR
     - as HDR
     - the verdict and ``mid_done >= j`` of the bank ``ppdu[0]``
     - ``o_ytone``
   * - other DATA
     - as HDR
     - as HDR
     - the verdict
     - ``o_ytone``

Here ``shift`` is the PPDU's CFO verdict (see below). On ``o_train`` the
read's lower tone is in ``tone``, with its bin in ``y[0]`` and the next
tone's bin in ``y[1]``, and the first and last pairs carry ``first`` and
``last``. The top tone of the last LTF1 pair, ``k_max + 17``, only
completes the pair. On ``o_ytone`` the first pilot carries ``first``, every
pilot carries ``pilot`` and its index ``pidx``, and the last data tone
carries ``last``, so the pilots end where ``pilot`` falls.

Because the bin offset is a multiple of 16, a pair keeps the parity of its
tones. On the positive side the lower bin of a pair is even and both bins
sit in word ``b / 2`` of the two halves. On the negative side the lower bin
is odd, and the upper bin comes from the next word of the even half, which
wraps to word 0 at the top of the FFT. For example, at 512 points the LTF1
pair ``(-1, 0)`` is bins 511 and 0, word 255 of the odd half and word 0 of
the even half. A one-tone read enables only the half that holds its bin.

The data tones step over pilots and the DC gap without a bubble, so a read
issues one pair or one tone per cycle. While ``i_pause`` is high nothing is
issued. The pause acts between reads, and reads already issued still come
out.

Midamble gate
-------------

A MID symbol is read like an MLTF symbol, and its tag (``dsym = j M`` and
``mid = m``) goes to the estimator with it. The data symbol that follows
midamble ``j`` has ``dsym = j M`` and waits at the gate until the weight
store's count ``mid_done`` of the bank ``ppdu[0]`` is at least ``j``, that
is until the midamble's own weight pass has written its last tone. We take
``M`` from the header in the PPDU's context entry (``hdr.mid_period``), so
the gate applies when ``M > 0``, ``dsym > 0`` and ``dsym mod M = 0``, and
``j = dsym >> log2(M)``. With ``M = 16``, DATA 16 waits for a count of 1,
DATA 32 for 2 and DATA 17 waits for nothing. A PPDU without midambles
(``M = 0``) never waits on the count.

The count belongs to the PPDU that holds the context entry. The weight store
clears it, with the other flags, in the cycle after the entry is given to a
new PPDU, and it never drops while the PPDU lives, so a count left by the
previous PPDU of the bank is gone long before any of the new PPDU's data
symbols is written. The buffer keeps no copy of it and compares the live
count on every cycle that the symbol waits.

A midamble pass may leave ``mimo_done`` clear, because the weight store
clears that flag at the first record of every pass. So during the read of
data symbol ``d`` the reader expects ``mimo_done`` only before the first
midamble, and ``mid_done >= floor(d / M)`` after it.

Channel update
--------------

With the decision-directed channel update on, the updater writes each
tone's refreshed ``H`` and weights back while the next data symbol is read,
and the weight store and the H store have one port per even-tone or
odd-tone half. The reader keeps its reads off those writes and never reads a
tone before its refresh from the symbol before. The setting comes per
context entry on ``i_track`` (only ``enable`` is used here) and is taken
when a read starts. It changes only DATA reads. HDR and training reads, and
every read of a PPDU with the update off, are exactly as described above.

A DATA read with the update on follows four rules.

* **Order.** The pilot phase is as before. The data pass that follows covers
  every occupied tone in ascending order, ``-k_max`` to ``-2`` and ``2`` to
  ``k_max``, pilots included. A pilot of the data pass carries ``pilot``
  and its ``pidx`` again, so that the tracker can hand it to the updater
  only. The data pass starts at ``-k_max``, which is never a pilot, so the
  first tone without ``pilot`` marks the end of the pilot phase.
* **Slots.** A free-running cycle bit, 0 in the first cycle after reset,
  selects the half. Tone ``k`` is issued only in a cycle whose bit equals
  ``k mod 2``. Every pilot is an odd tone, so the pilot phase takes one
  pilot per two cycles. In the data pass neighbours alternate, except from
  the last pilot to ``-k_max`` (both odd) and across DC (``-2`` then
  ``2``), which cost one bubble each.
* **Hold.** Data symbol ``d`` waits, tone by tone, for the refresh of data
  symbol ``d - 1``. Tone ``k`` is issued only once the refresh pointer
  ``i_wptr`` has passed it, that is when the pointer is valid, carries the
  PPDU's number, and has either ``dsym > d - 1`` or ``dsym = d - 1`` and
  ``tone >= k``. The pointer is registered at the input, so a tone can go in
  the cycle after the one in which ``i_wptr`` first shows its refresh. No
  update is made from the last data symbol of a PPDU or from the last one
  before a midamble, so DATA 0 and the first data symbol after a midamble
  (``d`` a multiple of ``M``) are not held, whether or not the updater
  sends records for the symbol before them.
* **Training start.** LTF1 to MLTF4 and MID reads start only while
  ``i_refresh_busy`` is low and no data-pass tone of an update-on read is
  in the reader's own two pipeline stages. The updater raises
  ``i_refresh_busy`` from the cycle after a tone leaves ``o_ytone`` until
  that tone's refresh is written, so a training pass never shares the MMSE
  lanes with a refresh. The symbol before a training read makes no update,
  but its tones still pass through the updater and raise
  ``i_refresh_busy``, so a MID read, or the next PPDU's LTF1 read, that
  follows that symbol back to back starts up to one loop latency late.
  When the reader keeps up with the input, the training symbol is written
  later than that and the rule costs nothing. The rule also keeps a
  training read off the refresh tones that an abort leaves in flight. HDR
  and DATA reads ignore the flag.

``o_hold_cycles`` counts the cycles in which a read runs, is neither paused
nor dropped, and its next tone is held by the pointer compare, whether or
not that cycle is the tone's slot. It is cleared by reset only and wraps at
``2^32``.

The hold acts only when two reads of one tone come closer than the refresh
loop. For example, at 512 points, read back to back, the top pilot (227) of
DATA ``d`` would be issued 46 cycles after its data-pass read in DATA
``d - 1``. Take a loop in which the pointer register shows a tone's refresh
from the 352nd cycle after its issue (351 cycles of latency and the
register). The tone can then go one cycle later, and in its own slot, so the
top pilot is issued 354 cycles after its previous read. The hold spreads
over the upper pilots, from pilot ``-77`` on, and lengthens the read by 308
cycles. Data-pass tones come about one read length (513 cycles) after their
previous read and are not held by such a loop. In steady flow the reader
waits for the next symbol to be written anyway, and the hold costs little or
nothing.

The pointer source has three requirements. The pointer may pass tone ``k``
only once every write that the next read of tone ``k`` depends on has
landed, the weight write of the MMSE lane included, because the hold
compares against nothing else. Records must come in the order of the data
pass and must move the pointer for every tone of a symbol that makes an
update, a skipped tone included. The pointer of a PPDU whose number comes
round again after 256 PPDUs must no longer be valid, because the compare
sees only the 8-bit number.

CFO verdict
-----------

The estimator sends one verdict (``i_icfo``) per PPDU once it has read the
PPDU's LTF1, and ``shift`` is its value (-1, 0 or +1). We keep it in the
PPDU's context entry (``ppdu[0]``) with the full 8-bit number, and a read
after LTF1 waits until that entry holds the verdict of its own PPDU.

A verdict is kept only while the entry holds its PPDU live, that is valid,
with the same number and not aborted. This is the same test that drops a
symbol, and it defines the end of a PPDU at this unit:

.. list-table::
   :header-rows: 1

   * - End
     - Seen in the context entry
   * - Done
     - ``valid`` falls when the sequencer frees the entry, after the
       framer's done for the PPDU has been served
   * - Abort
     - ``aborted`` rises, in the same cycle as the sequencer's abort
       broadcast, so the buffer needs no port for the broadcast
   * - Reuse
     - the entry holds another number (the sequencer frees an entry before
       it reuses it, so this case is only a guard)

An abort of a PPDU that is still in the acquisition register never reaches
the table, but such a PPDU has neither symbols nor a verdict. The verdict is
cleared in the cycle after its PPDU ends. A verdict that arrives after its
PPDU has ended is held for one cycle only, and nothing uses it, because
that PPDU's symbols are dropped.

The clearing matters because PPDU numbers wrap after 256. Say PPDU 14 gets
its verdict and ends, and every even PPDU after it is lost before its LTF1
is read, for example to an overflow while it waits in the acquisition
register. PPDU 270 then takes entry 0 with the number 14. If entry 0 still
held the verdict of PPDU 14, the LTF2 of PPDU 270 would be read at once
with the shift of PPDU 14 instead of waiting for its own.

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
     - logic
     - clock, synchronous active-low reset
   * - ``i_carrier``
     - in
     - ``carrier_t``
     - bandwidth (FFT size, ``k_max``, pilot count)
   * - ``i_fft``
     - in
     - ``fft_out_t``
     - bins ``2k`` and ``2k + 1``, ``k`` in bit-reversed order, at most one
       pair per cycle
   * - ``o_bank_release``
     - out
     - 2 bits
     - one-cycle pulse per bank when its symbol is read out or dropped
   * - ``i_ctx``
     - in
     - ``ctx_table_t``
     - drop check, the life of each CFO verdict, midamble period ``M``
   * - ``i_icfo``
     - in
     - ``icfo_t``
     - integer CFO verdict per PPDU
   * - ``i_wflag``
     - in
     - ``wflag_t``
     - weight-pass flags and midamble count ``mid_done`` per bank
   * - ``i_pause``
     - in
     - logic
     - hold the read between tones
   * - ``i_track``
     - in
     - ``track_cfg_t [1:0]``
     - channel update setting per context entry, only ``enable`` is used
   * - ``i_wptr``
     - in
     - ``refresh_ptr_t``
     - refresh write pointer, the last refresh record that the updater issued
   * - ``i_refresh_busy``
     - in
     - logic
     - a refresh tone is in the updater or the MMSE lanes
   * - ``o_train``
     - out
     - ``train_t``
     - LTF1, LTF2, MLTF and MID pairs to the estimator
   * - ``o_ytone``
     - out
     - ``ytone_t``
     - HDR and DATA tones to the detector
   * - ``o_hold_cycles``
     - out
     - 32 bits
     - cycles held by the refresh pointer

Timing
------

A pair or tone appears on the output two cycles after it is issued (RAM
read, then output register). A read starts in the cycle after its bank is
full and its gate is open, and issues its first pair or tone one cycle
later. The release pulse comes one cycle after the last issue. The flags
and the midamble count are not registered at the input, so a data symbol
held by the count is started at the clock edge that first sees the count
reach ``j``.

.. list-table::
   :header-rows: 1

   * - Read
     - 512 points
     - 1024 points
     - 2048 points
   * - LTF1 (cycles)
     - 258
     - 498
     - 978
   * - LTF2, MLTF and MID (cycles)
     - 240
     - 480
     - 960
   * - HDR and DATA (cycles)
     - 480
     - 960
     - 1920
   * - DATA with the update on (cycles)
     - 513
     - 1025
     - 2049

These are the read lengths without pauses. With the update on a DATA read
takes ``2 n_pilots + 2 (k_max - 1) + 1`` cycles from its first issue,
without holds, and one more when its first pilot has to wait for an odd
cycle. The reader does not yet start
the next symbol's pilots while the current data tones finish, so two reads
never overlap.

Assertions
----------

``a_no_overwrite`` fires when a pair is written into a full bank, which is
the never-overwrite rule. For each bank, ``a_open_with_credit`` keeps a copy
of the feeder's credit and fires when a symbol opens the bank without it,
``a_release_pulse`` checks that a pulse leaves the bank free and is the
symbol's only one, ``a_credit_free`` that a bank with its credit holds no
symbol, and ``a_read_bank_held`` that a bank under read shows no release.
Further assertions check that only a full bank is read, that no bank is
written and read in one cycle, that pair indices lie inside the FFT size,
that a training pair keeps its parity, that reads step up in the order
above, and that nothing is issued during a pause. ``a_hdr_after_pass`` and
``a_data_after_pass`` fire when the HDR read, or the read of DATA 0, starts
without its bank's pass flag, and ``a_hdr_pass_kept`` and
``a_data_pass_kept`` when an HDR or DATA tone is issued while that flag is
clear. After the first midamble of a PPDU the MIMO flag gives way to the
count: ``a_mid_after_pass`` fires when the read of DATA ``j M`` starts with
``mid_done`` below ``j``, and ``a_mid_pass_kept`` when a tone of data symbol
``d`` is issued with ``mid_done`` below ``floor(d / M)``.
``a_issue_with_verdict`` fires when a tone after LTF1 is issued without the
verdict of its own PPDU, and ``a_kind_known`` when the FFT writes a symbol
whose kind is past MID.

For the channel update, ``a_slot_parity`` fires when a tone of an update-on
DATA read is issued outside its slot, ``a_read_after_refresh`` when a held
tone is issued before the registered pointer has passed it (checked from the
live tag, setting and midamble period, not from the latched state), and
``a_train_after_refresh`` when a training read starts while
``i_refresh_busy`` is high. ``a_update_pass_ascends`` checks that the data
pass steps by one tone, or from ``-2`` to ``2``, and ``a_update_mode_kept``
that the setting does not change during a read.

Verification
------------

``make test-symbuf`` runs ``tb_ane_symbuf``. A behavioral FFT writer writes
each symbol as pairs in bit-reversed order with random gaps, and keeps the
feeder's credits from ``o_bank_release``. The context table gives each PPDU
its entry at its LTF1, marks it aborted halfway through the symbol where
the PPDU is aborted, and frees it up to 40 cycles after the last symbol of
the PPDU is released. As in the sequencer, a PPDU waits for its entry to be
free, and its header fields (the midamble period) reach the entry when its
first data symbol is written. Models of the estimator and the weight store
give the CFO verdict after each LTF1 read and the weight flags after the
LTF2 and MLTF4 reads, each after a random delay. The weight-store model also
counts a midamble after the last MID symbol of a midamble is read, clears
the MIMO flag when that symbol's read begins, and clears the flags and the
count of an entry in the cycle after it is given to a new PPDU. Every other
count comes within 100 cycles of the start of that read, before the next
data symbol is written, and the others 600 to 2000 cycles after it.
``i_pause`` toggles at random, with an occasional stall of 500 to 3000
cycles, so the writer often waits for a release.

The run has three parts. The first covers thirteen PPDUs at 512, 1024 and
2048 points, every shift at every size and a return from 2048 to 512
points, three of them aborted part way. The second, at 512 points, takes
the PPDU number round twice while the even PPDUs are lost, and the odd
PPDUs keep running (most are aborted in their HDR, one in eight runs to
the end). The third holds the thirteen midamble PPDUs below, in this order,
so that each takes the other entry from the one before it.

.. list-table::
   :header-rows: 1

   * - Points
     - n_ss (n_mid)
     - M
     - n_sym
     - Midambles
     - Case
   * - 512
     - 1 (1)
     - 16
     - 97
     - 6
     -
   * - 512
     - 2 (2)
     - 16
     - 81
     - 5
     - the other entry holds a count of 6
   * - 512
     - 4 (4)
     - 16
     - 18
     - 1
     - the entry's previous PPDU left a count of 6
   * - 512
     - 2 (2)
     - 32
     - 33
     - 1
     -
   * - 512
     - 3 (4)
     - 64
     - 66
     - 1
     -
   * - 512
     - 2 (2)
     - 16
     - 32
     - 1
     - ``n_sym`` a multiple of ``M``
   * - 512
     - 1 (1)
     - 16
     - 16
     - 0
     - ``n_sym = M``
   * - 512
     - 2 (2)
     - 0
     - 40
     - 0
     - DATA 16 and 32 must not wait
   * - 512
     - 4 (4)
     - 16
     - 40
     - 1
     - aborted in MID symbol 2 of midamble 2
   * - 512
     - 1 (1)
     - 16
     - 20
     - 1
     -
   * - 1024
     - 4 (4)
     - 16
     - 34
     - 2
     - the entry's previous PPDU was aborted with a count of 1
   * - 2048
     - 2 (2)
     - 16
     - 17
     - 1
     -
   * - 512
     - 1 (1)
     - 0
     - 3
     - 0
     - back to 512 points

.. list-table::
   :header-rows: 1

   * - Wrap
     - Older PPDU of the number
     - Even PPDUs in between
     - Wrapped PPDU
   * - 1
     - 14, shift -1, ends and is freed
     - 16 to 268, lost before the table
     - 270 (number 14), shift +1
   * - 2
     - 272, shift 0, aborted in its last symbol
     - 274 to 526, aborted during LTF1
     - 528 (number 16), shift -1

The NumPy script writes the expected reads (tone, bins, flags, and the
midamble count that each read needs) from the specification and from this
page's rules, and the testbench checks every read's order, tag, flags and
data (each bin carries a hash of its symbol and bin), that every symbol is
released once, in order and from its own bank, that no tone of a symbol
comes out more than a cycle after its release, that no bubble appears
inside a read except behind a pause, that no HDR or DATA 0 is read before
its pass flag, and that the aborted PPDUs only lose reads.

The testbench also keeps its own model of the verdict rule above, and logs
for each PPDU the cycles in which its verdict was taken and cleared. Every
tone after LTF1 must come out at least four cycles after the verdict of its
own PPDU was taken (the gate opens in the next cycle and the tone needs
three more), and no more than one cycle after that verdict was cleared.
Since the bins of the wrapped PPDUs are checked with their own shift, a
stale shift shows up twice. A buffer that keeps a verdict past its PPDU
fails this run: the LTF2 of PPDU 270 comes out before its verdict, with the
bins of PPDU 14's shift. The testbench fails if the writer never had to
wait for a release, if either wrapped PPDU was not read, or if no verdict
was cleared by a free or by an abort.

For the midamble gate the model logs the cycle in which each PPDU's count
reached each value. The first tone of DATA ``j M`` must come out at least
four cycles after the count reached ``j`` (the gate sees the count in the
next cycle and the tone needs three more), and every tone of data symbol
``d`` must come out with a count of at least ``floor(d / M)``. When the
count is the last thing the symbol waits for, that is when it is set after
the symbol is full and the symbol before it has been released, the first
tone must come out exactly four cycles later, or later only behind a pause.
The testbench fails if fewer than five data symbols were held until their
count or if none found its count already set.

On copies of the design, each of these faults failed the run: no midamble
gate, a wait for ``j + 1`` or for ``j - 1``, the other entry's count, the
count of the bank being read instead of the PPDU's entry, a period one step
too long, no exception for ``M = 0`` (the run then hangs at DATA 8 of the
PPDU without midambles), and MID read as one tone a cycle. A testbench whose
model does not clear the count for a new PPDU fails at DATA 16 of the third
midamble PPDU, so that case does see a stale count. The buffer keeps no copy
of the count and relies on the weight store to clear it.

The last run made 541,614 reads with 5,502,045 checks and passed, with
every assertion active. It cleared 57 verdicts by a free and 230 by an
abort, counted 20 midambles, and held 8 of the 20 gated data symbols until
their count.

The proof ``symbuf`` (``make formal-symbuf``, at 512 points) covers the read
order, the bins and halves of every pair and tone, the verdict rule and the
bank rule, with a free writer that keeps the credit rule and a free context
table. Its model of the verdict registers is cleared by the rule above, and
every read after LTF1 must find the verdict of its own PPDU there. MID
symbols, and the unused kind codes past MID, are read as training there.

The proof also covers the read gate. A reader that waits on a full symbol of
a live PPDU must start in the next cycle exactly when the gate of the read
order table is open. The flags, the count and the midamble period in the
context entry are free in every cycle, and the tag's ``dsym`` is free, so
the midamble gate is proved for every ``dsym``, ``M`` and count, in both
directions (never early and never late). Each of the faults above, and an
HDR read that ignores ``hdr_done``, fails the proof. The assertions that a
flag or the count holds during a read check the weight store, which is free
in the proof, so they are left to the simulations.

``tb_ane_symbuf`` ties the channel update off. The proof ``symbuf`` does
the same, so it covers reads with the update off only.

Channel update tests
~~~~~~~~~~~~~~~~~~~~

``make test-symbuf`` then runs ``tb_ane_symbuf_track``, which sits in
``dv/unit/symbuf_track`` to get its own coverage build. It uses the same
writer, context table and flag models, with a lighter random pause (about one cycle
in ten) and a 3000-cycle stall where a case asks for it. A stub of the
refresh loop stands in for the updater. It takes each data-pass tone of an
update-on DATA symbol as it leaves ``o_ytone``, moves ``i_wptr`` to it a
fixed odd latency L after the tone's issue, and keeps ``i_refresh_busy``
high while any tone waits for its record. For a symbol that makes no
update it sends no record, or a record that only moves the pointer, as the
case says. The NumPy script writes the expected order and flags from the
rules above, and for every tone whether it is held and by which symbol.

.. list-table::
   :header-rows: 1

   * - Points
     - Update
     - L
     - Case
   * - 512
     - on
     - 351
     - six data symbols, one written every ``4 N`` cycles (steady flow)
   * - 512
     - on
     - 351
     - stall in DATA 2, then back-to-back reads
   * - 512
     - off
     - 351
     - between two PPDUs with the update on
   * - 512
     - on
     - 351
     - 40 data symbols, ``M = 16``, no records for the symbols before a
       midamble and the last one
   * - 512
     - on
     - 351
     - 34 data symbols, ``M = 16``, records for those symbols only move the
       pointer
   * - 512
     - on
     - 601
     - loop longer than a read, so data-pass tones are held too
   * - 512
     - on
     - 1201
     - aborted in DATA 3 with refresh tones in flight
   * - 512
     - on
     - 351
     - written at once after the abort, no pauses up to its first read
   * - 1024
     - on
     - 351
     - 4 streams, stall in DATA 1
   * - 2048
     - on
     - 351
     - 4 streams, stall in DATA 1
   * - 2048
     - off
     - 351
     -
   * - 512
     - on
     - 351
     - back to 512 points

Besides the order, flags and bins, the testbench keeps its own model of the
issue rules. A tone may issue in cycle ``c`` when no pause is sampled, the
cycle bit (counted from reset) matches its parity if the read is update-on,
and, for a held symbol, the stub's pointer showed the tone's refresh from
the symbol before by cycle ``c - 1``. Every tone must issue in such a cycle,
and every tone after the first of a read in the first such cycle after the
tone before it, so a missing or extra bubble fails. The hold counter must
grow, between two tones of a read, by exactly the cycles in which the model
found the tone not yet refreshed and no pause. Across a read boundary it may
grow by less, because the wait before a read starts is not counted. A
training read whose cycle before its first pair had no pause started in that
cycle, and it must find ``i_refresh_busy`` low and no data-pass tone issued
in the two cycles before. The PPDU after the abort must have been blocked
in the cycle before its start. The testbench fails if the hold never acted,
if no tone waited for its slot, if the PPDU after the abort never waited, or
if no training start could be checked.

Two flags of the reader have no port, so the testbench reads them inside
the symbol buffer. In every cycle out of reset in which the update is off
for the read, the hold must be disarmed. With the hold reset to armed, no
port changes, because every read start sets it again, but a later fault
that arms it for an update-off read would stall that read for good.

On copies of the design, each of these faults failed the run: no hold, no
slot rule, a compare one tone short, a compare that ignores the PPDU
number, no exception after a midamble (the run then hangs in the 40-symbol
case), no training-start rule, a training-start rule that ignores the
reader's own pipeline, and a data pass without pilots.

The last run made 108,792 reads with 892,121 checks and passed. The model
counted 24,955 held cycles and 2,622 slot waits, 910 tones were held, and
the hold counter read 26,136. The new process of the flag check shifted the
testbench's random pauses, hence the change from the run before it. The paced PPDU was never held. The PPDU after
the abort waited for the loop and started in the first cycle it was free.

The proof ``symbuf_hold`` (``make formal-symbuf``, at 512 points) takes the
pointer, ``i_refresh_busy``, the pause, the flags and the context entries
free in every cycle, with the update settings and the midamble periods
fixed for the run and a writer that never reaches a full bank. It proves
that every tone of an update-on DATA read leaves two cycles after a cycle
of its own parity, and that a held tone leaves only if the pointer had
passed it in the cycle before its issue, with the hold worked out from the
output tag, and that no training read starts in a cycle with
``i_refresh_busy`` high. No hold, no slot rule, a compare one tone short, a
compare that ignores the PPDU number, a hold after a midamble, a
training-start rule without the busy flag and one that lets LTF1 through
each fail the proof. The part of the training-start rule that covers the
reader's own pipeline is checked by the simulation only.

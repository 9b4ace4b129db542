Control: sequencer and register block
=====================================

The sequencer ``ane_sequencer`` runs the PPDUs. It numbers each PPDU that
fine timing finds, keeps the two-entry context table, sends the symbol
descriptors to the feeder, handles the header request and its timeout,
aborts PPDUs, arms the packet detector and writes one report per PPDU. The
register block ``ane_csr`` is the APB4 slave of the interface page and hands
the settings to the sequencer and the other units. Software sees the map in
``sw/ane_ofdmrx_regs.h``.

Sequencer
---------

Acquisition and contexts
~~~~~~~~~~~~~~~~~~~~~~~~

PPDU numbers count up from 0 after reset, one for each ``i_sync`` with
``found`` set. The found PPDU first lands in the acquisition register (LTF
index, CFO, RSSI, and ``i_cfg.track`` of that cycle) and moves into its
context entry (``ppdu[0]``) in the next cycle in which that entry is free
and no event is being served. The entry is cleared and gets the number,
LTF index and CFO, and the same slot of the update settings table
(``o_track``) gets the settings. It stays valid until the framer's done
pulse for the PPDU has been served, so the entry is freed two or more
cycles after ``i_ppdu_done``.

We keep the update settings in a table of their own rather than in
``ctx_t``, so the many users of the context table are left alone. The
table is written only when an entry is allocated, and an allocation needs
a free entry, so the settings of a valid entry never change. The slot of a
freed entry keeps its old value until the next allocation, which is
harmless because every user checks the entry first.

``o_wait_valid`` and ``o_wait_cnt`` give the oldest sample that the
ingress buffer must keep and that the feeder's keep count does not cover.
The first case that applies is taken:

#. The issuer's PPDU before the feeder has taken its LTF1 descriptor.
   ``o_wait_cnt`` is its LTF index less N/64, the first sample of its LTF1
   window.
#. The issuer's PPDU from the moment MLTF4 is held at the header gate (see
   Descriptors) until the feeder takes the MLTF4 descriptor.
   ``o_wait_cnt`` is the start count of the MLTF4 window.
#. A PPDU waiting in its entry for the issuer, then the PPDU in the
   acquisition register, again with the LTF index less N/64.

From LTF1 on, the feeder's own keep count covers the PPDU, except while
MLTF4 is held, because the feeder's slot is then empty. Case 2 closes that
gap, so a late header verdict ends in an overflow abort before any sample
of the MLTF4 window is overwritten (see Header timing). Case 2 lasts until
the feeder takes MLTF4, not until the gate opens, because a feeder that is
not ready can leave the offered descriptor waiting for any number of
cycles. The feeder's keep count names the window two cycles after it takes
the descriptor, and the registered wait count covers it until then.

The issuer's PPDU is always the oldest, and its MLTF4 window starts before
any later PPDU's samples. In fact no later PPDU can be found while MLTF4 is
held, because the detector stays disarmed until the held PPDU's header is
decoded. The order matters because the ingress check pulses only when a
lag first reaches its limit. Once the named PPDU is aborted, the count
moves to the next one, whose lag is smaller, and that PPDU raises its own
pulse later. An ``i_overflow_wait`` aborts the PPDU that ``o_wait_cnt``
named, and an ``i_overflow`` aborts the PPDU of the last descriptor the
feeder took.

Descriptors
~~~~~~~~~~~

The issuer ``ane_seq_issue`` sends the descriptors of one PPDU at a time in
the order LTF1, LTF2, HDR, MLTF1 to MLTF4, DATA 0 to ``n_sym - 1``, with the
MID descriptors of each midamble between the data symbols around it. A PPDU
allocated while the issuer is busy waits for it. Each descriptor's window
starts N/64 samples before the useful part of its field, and ``tag.offset``
is the start less ``T0 - N/64``. The offset grows by a fixed step per field,
which depends only on the next descriptor: N + C before a DATA, 5N/4 before
any field with CP 1/4, and N before LTF2. No descriptor needs a multiply,
midambles included.

.. list-table::
   :header-rows: 1

   * - Descriptor
     - ``tag.offset``
     - Step to the next
   * - LTF1
     - 0
     - N
   * - LTF2
     - N
     - 5N/4
   * - HDR
     - 2N + N/4
     - 5N/4
   * - MLTF m (1 to 4)
     - 2N + 5mN/4 + N/4
     - 5N/4, after MLTF4 N + C
   * - DATA d
     - 2N + 25N/4 + d (N + C) + b(d) n_mid 5N/4 + C
     - 5N/4 before a MID, otherwise N + C
   * - MID m of midamble j
     - 2N + 25N/4 + j M (N + C) + ((j - 1) n_mid + m) 5N/4 + N/4
     - 5N/4, after MID ``n_mid - 1`` N + C

Here ``b(d) = floor(d / M)`` counts the midambles before DATA d, as on the
air interface page. For example at 80 MHz with CP 1/8 (N = 512, C = 64)
DATA 0 has the offset 4288 and starts at ``T0 + 4280``. With CP 1/16, two
streams and M = 16, DATA 15 has the offset 12416, the two MID descriptors
13056 and 13696, and DATA 16 14240.

MLTF4 is held until the context entry has ``hdr_ok`` (the header gate), and
DATA uses the header's CP. After DATA d the issuer sends a midamble when the
header's period M is not zero, the low ``log2 M`` bits of d are all ones
(so ``(d + 1) mod M = 0``) and d is not the last data symbol. The midamble
is ``n_mid`` MID descriptors (1, 2, 4 and 4 for one to four streams) with
``tag.dsym = d + 1``, which is ``j M``, and ``tag.mid = m``. A PPDU whose
``n_sym`` is a multiple of M therefore ends without a midamble. ``tag.last``
is set on DATA ``n_sym - 1``, ``tag.dsym`` is zero outside DATA and MID,
and ``tag.mid`` is zero outside MID. A descriptor already offered stays
until the feeder takes it, even if its PPDU is aborted meanwhile (the feeder
drops it by its tag), and no further descriptor of an aborted PPDU is sent.
There is one idle cycle between two descriptors.

When the feeder takes the last MID descriptor of a midamble of a live PPDU,
the issuer counts the midamble. ``o_stat.midamble`` pulses in the next
cycle, and the PPDU's report count ``mid_count`` goes up by one.

Header request
~~~~~~~~~~~~~~

``i_hdr_done`` for a live PPDU starts the response timer. It comes one
cycle after the request's last beat is accepted. A response is accepted if
its number matches the outstanding request, up to and including the cycle
``i_cfg.hdr_timeout`` cycles after the ``i_hdr_done`` cycle. The timeout
fires in that cycle only if no response arrives in it. With a timeout of 0
that is the ``i_hdr_done`` cycle itself, so the timer compare is made there
too, and a response in the same cycle is still accepted. Any other
response is dropped and counted as stale, as the interface page's
concurrent requests give. ``o_hdr_rsp_ready`` comes
from a flop that loads ``i_rst_n``, so it is low from the second cycle of
reset through the first cycle after it, and a response can be accepted again
in the second cycle after reset.

An accepted response is decoded one cycle later. With the CRC passed and
every field in range the entry gets ``hdr_ok`` and the fields. Otherwise the
PPDU is aborted for a CRC failure (reason 1) or a field out of range
(reason 2). A field is out of range when ``n_ss`` exceeds the number of
bits set in the live antenna mask, the modulation or CP code is reserved,
``n_sym`` is zero, or the PPDU is too long. The length rule of the air
interface page lets the data and midamble samples,
``n_sym (N + C) + n_midambles n_mid 5N/4``, reach at most ``512 (N + C)``.
In units of N/16 a data symbol takes 17, 18 or 20 units and a MID symbol
20, so the longest PPDU that fits does not depend on N. The decode compares
``n_sym`` with the largest length that fits, read from a 64-entry constant
table indexed by the CP, M and ``n_ss - 1``. A function of the sequencer
fills the table at elaboration, searching the lengths midamble by midamble.
The entry for M = 0 is 512, so the same compare also rejects ``n_sym``
above 512. The compare sits beside the other field checks, and the bad
header still rearms the detector four cycles after the response is
accepted, as the abort table of the specification gives.

.. list-table:: Longest ``n_sym`` with midambles
   :header-rows: 1

   * - M, ``n_ss``
     - CP 1/16
     - CP 1/8
     - CP 1/4
   * - 16, 1
     - 477
     - 479
     - 482
   * - 16, 2
     - 448
     - 449
     - 456
   * - 16, 3 or 4
     - 399
     - 400
     - 412
   * - 32, 1
     - 494
     - 495
     - 497
   * - 32, 2
     - 479
     - 480
     - 482
   * - 32, 3 or 4
     - 448
     - 449
     - 456
   * - 64, 1
     - 503
     - 504
     - 505
   * - 64, 2
     - 495
     - 496
     - 498
   * - 64, 3 or 4
     - 479
     - 480
     - 484

For example at CP 1/4 with four streams and M = 16, 412 data symbols and
25 midambles of four MID symbols fill exactly ``512 (N + C)``, and 413 are
rejected.

Header timing
~~~~~~~~~~~~~

The header gate holds MLTF4 while the header is decoded outside the
receiver, so the verdict must come back before MLTF4 is due. The figures
are tightest at 2048 points (320 MHz, 1.125 cycles per sample). They count
from the last sample of the HDR window, with the LDPC decoder always ready
and the request's last beat as the feeder and FFT page derives it (Feeder
timing).

.. list-table:: Header timing at 2048 points
   :header-rows: 1

   * - Event
     - After the HDR window's last sample
   * - Header request's last beat (``i_hdr_done``)
     - about 3700 cycles (3536 by ``make test-top_targets_320``)
   * - MLTF4's sample N/2 arrives, its feed can start
     - 4.5 N samples, 10,368 cycles
   * - The lag of the MLTF4 window's first sample reaches 4080
     - 4 N + 4081 samples, 13,807 cycles

A verdict within about 6650 cycles of the request's last beat therefore
costs nothing. A later one delays the MLTF4 feed, and the feeder catches up
afterwards, because the windows that are then complete in the buffer go in
at one pair per cycle. The reset value of ``HDR_TIMEOUT`` (1440 cycles)
fires about 5120 cycles after the HDR window's last sample, which leaves
some 5200 cycles of margin against the verdict that costs nothing.

A timeout of up to about 10,100 cycles still fires before any overflow, so
such a PPDU ends as a header timeout. With a longer timeout (the register
has 16 bits) and no verdict by 13,807 cycles, the overflow check on the held
window aborts the PPDU as an overflow instead. The ingress buffer pulses
``i_overflow_wait`` two cycles after the lag reaches 4080, the abort and
its report take the same path as every other overflow, no MLTF4 descriptor
is sent, and the verdict that comes later is dropped as stale. At 512 and
1024 points MLTF4 is due at least as many cycles after the HDR window,
while the header request ends earlier, so the 2048-point figures bound
every size.

Aborts and events
~~~~~~~~~~~~~~~~~

Six sources queue an event with a PPDU number, each in its own register:
the framer's done pulse, a failed verdict, the header timeout,
``i_overflow``, ``i_overflow_wait`` and ``i_sig_loss`` (for the newest
PPDU). One event is served per cycle, in that order of priority. An abort
event for a PPDU that is still live marks its entry aborted (or empties the
acquisition register) and sends ``o_abort`` in the same cycle. An abort for
a PPDU that has already ended or been aborted is ignored, so the first
reason wins. The done event frees the entry. An event can wait a few cycles
behind others, and an assertion checks that no event is overwritten before
it is served.

Arming
~~~~~~

The sequencer tracks the newest acquired PPDU. Its last sample is unknown
from the sync verdict until the header has been decoded, and then it is
``T0 + 2N + 25N/4 + n_sym (N + C) + n_midambles n_mid 5N/4 - 1``, computed
with shifts and adds in three stages. The first takes the data part and the
number of MID symbols, ``(n_sym - 1) >> log2 M`` shifted left by
``log2 n_mid``, the second adds 5N/4 samples for each MID symbol, and the
third adds ``T0``. The last sample is therefore known four cycles after the
response is accepted, long before the PPDU ends. The detector
is armed while ``ENABLE`` is set, no commit is pending, the acquisition
register is empty, no detection is being confirmed, and the newest PPDU has
either ended by abort or its last sample lies behind ``i_wr_cnt``. A false
alarm arms it two cycles after the verdict, and an abort of the newest PPDU
two cycles after the abort event is served (the abort table of the
specification counts these from the event).
``o_det_arm`` is registered and drops in the cycle after a detection.

Signal loss
~~~~~~~~~~~

The ingress compares a window of N samples with the loss limit every N/8
samples while ``o_loss_arm`` is high, and reports each compare on
``i_loss_check`` with the count of the window's last sample on
``i_loss_cnt`` and ``i_sig_loss`` set if the window is below the limit.
The sequencer follows the newest PPDU from its sync verdict and queues a
signal-loss event for a window below the limit unless more than N/4 of its
samples lie in the current training region or it ends after the PPDU's
last sample (the rule of the specification, PPDU cut short). ``o_loss_arm``
is high while it follows a PPDU.

A training region is one run of MLTF or MID symbols, at least 5N/4
samples long, so a window holds more than N/4 of its samples exactly when
it ends from N/4 samples past the region's first sample to 3N/4 - 1
samples past its last. The sequencer holds that range of window ends to
skip. At the sync verdict it is the MLTF region's, ``T0 + 7N/2`` to
``T0 + 9N - 2``. When the header is decoded, the last sample is known,
together with the step to the next midamble, ``M (N + C) + n_mid 5N/4``.
Once ``i_wr_cnt`` is 16 samples past the range's end, the range moves on
by that step in the next cycle. The 16 samples cover the ingress's eight
cycles from a window's last sample to its compare, so no window of the
old range is still on its way, and the next midamble is at least 16
symbols ahead, so one compare per cycle keeps up. With no midambles the
range stays on the MLTF region. The sequencer stops following the PPDU
when it is aborted, when a newer one is found, or once ``i_wr_cnt`` is 16
samples past its last sample.

For example, at 512 points and CP 1/16 with a midamble every 16 symbols
and ``n_sym`` = 33 (one stream), the last MID symbol ends at ``T0 + 22911``
and the last sample is ``T0 + 23455``. Window ends from ``T0 + 22400`` to
``T0 + 23294`` are skipped. The last window can end at ``T0 + 23392``, 63
samples before the last sample, and then holds 31 MID samples, so it is
judged and a lost last data symbol aborts the PPDU.

The verdict on the last window that ends at or before the last sample
comes before the PPDU's last beat. The last FFT window ends N/64 samples
before the last sample, which arrives 36 cycles later at every size (N/64
samples at 2, 4 or 8 in 9 cycles). The ingress compares the window eight
cycles after that, and the event is served within six more. The last beat
cannot leave before the FFT has put out the last symbol, which takes at
least 26 + N/2 - 1 cycles after its last pair went in (feeder and FFT
page), 281 cycles at 512 points, plus the symbol buffer, detection and
demapper. An assertion (``a_loss_verdict_before_done``) checks that the
framer's done of a live PPDU comes only after a compare of a window ending
less than N/8 samples before its last sample (or later), with no
signal-loss event still queued, since the done event is served first.

Commit
~~~~~~

``i_commit_req`` sets ``o_commit_pending``. The live settings take the
shadow value ``i_cfg.carrier`` in the first cycle in which no PPDU is in
the acquisition register or the context table, no detection is being
confirmed and ``i_feeder_idle`` is high. ``o_det_restart`` pulses in the
next cycle. A request in the same cycle as the copy is merged into it.

The shadow value is checked in that same cycle. If it holds the reserved
bandwidth (``BW_RSVD``) or an antenna mask of zero, the commit is refused.
The live settings keep their value and the detector is not restarted, but
``o_commit_pending`` clears as after a copy, so the detector is armed
again. ``o_commit_refused`` is set in the next cycle, together with the
``commit_refused`` pulse of ``o_stat``, and stays set until the next
commit that is copied. Checking at the copy rather than at the request
matters, because software may rewrite ``CARRIER`` while a commit is
pending, and the value copied is the one of the copy cycle. The live
settings therefore never hold a value that the rest of the receiver
cannot run (a reserved size would act as 2048 points with no LTF
reference, and a zero mask would fail every header on range).

Reports
~~~~~~~

Every served abort and every done of a PPDU that was not aborted writes a
``report_t`` into a four-entry FIFO, in the order in which the events are
served. A report that finds the FIFO full is dropped and pulses
``o_stat.rpt_drop``. A false alarm gives no report. The report of a PPDU
aborted in the acquisition register has only the number, reason, aborted
flag, RSSI, CFO and LTF index. A PPDU aborted after a midamble reports the
midambles taken up to the abort.

.. list-table:: Report sources
   :header-rows: 1

   * - Field
     - Source
   * - ``flags``
     - bit 0 the header CRC passed, bit 1 the fields were in range too,
       bit 2 aborted, bit 3 ``i_icfo.shift`` was not zero
   * - ``hdr_info``
     - the accepted response's info, CRC failed or not
   * - ``rssi_qdb``
     - ``i_rssi`` of the last ``i_rssi_valid`` up to the sync verdict, or
       zero if none came since the previous verdict
   * - ``snr_qdb``
     - ``i_sinr_rpt`` of the PPDU, zero for streams above ``n_ss``
   * - ``cfo``
     - the context CFO plus ``shift`` times 2^(36 - log2 N), the NCO step
       of 16 tones
   * - ``sat_count``
     - sum of ``i_sat_count`` over the PPDU, saturating at 65535
   * - ``mid_count``
     - midambles of the PPDU whose last MID descriptor the feeder has
       taken, as counted by ``o_stat.midamble``

The report fields and the report FIFO sit in ``ane_seq_report``. The
quarter-dB values come from ``ane_seq_qdb``, which computes
``40 log10(x)`` as ``12.0412 log2(x)``. A leading-one detector gives the
octave, and a 32-entry table gives ``log2`` of the next five bits at the
middle of each step. The table error is at most 0.27 quarter dB and
rounding adds 0.5, so the result is within 0.25 dB. A zero input reads as
zero whatever its exponent. RSSI is clipped at 0 and SNR to 0 .. 255. The
converter has a latency of three cycles.

The ingress buffer measures the RSSI when fine timing confirms the second
LTF peak, which is about 30 cycles before the verdict. The report block
therefore holds the newest converted RSSI and copies it into the
acquisition register with the verdict, and from there into the context
entry. An assertion checks that every found verdict has an RSSI waiting.

Event pulses
~~~~~~~~~~~~

``o_stat`` carries one-cycle pulses: ``detect`` for each ``i_det``,
``false_alarm`` for each verdict without ``found``, ``ppdu_ok`` for each
served done of a live PPDU, one pulse per served abort on the field of its
reason (``overflow`` covers both overflow sources), ``rpt_drop``,
``hdr_stale``, ``commit_refused`` and ``midamble`` (see Descriptors).

Sequencer ports
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_cfg``
     - in
     - settings from the register block, ``carrier`` is the shadow value
   * - ``i_commit_req``, ``o_commit_pending``
     - in, out
     - commit request pulse, pending level
   * - ``o_commit_refused``
     - out
     - the last commit was refused, cleared by the next one copied
   * - ``o_carrier``
     - out
     - live carrier settings, reset value as ``CARRIER_LIVE`` (interface
       page)
   * - ``o_det_arm``, ``o_det_restart``, ``i_det``
     - out, out, in
     - packet detector arm level, restart pulse, detection
   * - ``i_sync``
     - in
     - fine-timing verdict
   * - ``i_wr_cnt``
     - in
     - live sample count of the ingress buffer
   * - ``i_rssi_valid``, ``i_rssi``
     - in
     - RSSI of the PPDU being confirmed, ahead of its verdict
   * - ``o_desc_valid``, ``o_desc``, ``i_desc_ready``
     - out, out, in
     - descriptors to the feeder
   * - ``i_feeder_idle``
     - in
     - nothing in the feeder or the FFT
   * - ``o_wait_valid``, ``o_wait_cnt``
     - out
     - oldest sample of the oldest PPDU not yet fed
   * - ``i_overflow``, ``i_overflow_wait``
     - in
     - overflow of the fed or the waiting PPDU
   * - ``i_loss_check``, ``i_loss_cnt``, ``i_sig_loss``
     - in
     - a power window compared, the count of its last sample, and below the
       loss limit
   * - ``o_loss_arm``
     - out
     - signal-loss check enable
   * - ``i_hdr_done``, ``i_hdr_done_ppdu``
     - in
     - header request sent
   * - ``i_hdr_rsp_*``, ``o_hdr_rsp_ready``
     - in, out
     - header response
   * - ``i_icfo``, ``i_sinr_rpt``
     - in
     - integer CFO verdict and mean SINR per PPDU, for the report
   * - ``i_sat_valid``, ``i_sat_ppdu``, ``i_sat_count``
     - in
     - saturated soft bits per tone
   * - ``i_ppdu_done``, ``i_ppdu_done_ppdu``
     - in
     - framer done pulse
   * - ``o_ctx``
     - out
     - context table, registered
   * - ``o_track``
     - out
     - update settings per context entry (``track_cfg_t [1:0]``),
       registered, zero after reset
   * - ``o_abort``
     - out
     - abort broadcast, one cycle
   * - ``o_rpt_tvalid``, ``o_rpt_tdata``, ``i_rpt_tready``
     - out, out, in
     - report stream
   * - ``o_stat``
     - out
     - event pulses
   * - ``o_busy``, ``o_armed``
     - out
     - a PPDU in flight or waiting, detector armed

Register block
--------------

``ane_csr`` decodes ``i_paddr[11:2]`` and answers every transfer in its
access phase. ``o_pready`` comes from a flop that loads ``i_rst_n``, so it
is low from the second cycle of reset through the first cycle after it. Read
data is the register value in the access cycle, and writes take effect at
the end of it. Unmapped addresses, byte strobes and counter writes behave as
the interface page's Registers section gives, so a write of 1 to ``COMMIT``
bit 0 needs strobe 0.
``o_commit_req`` pulses in the cycle after the write.

.. list-table:: Interrupt status bits
   :header-rows: 1

   * - Bit
     - Set by
   * - 0 PPDU_DONE
     - ``ppdu_ok``
   * - 1 ABORT
     - ``hdr_crc``, ``hdr_range``, ``hdr_timeout``, ``overflow`` or
       ``sig_loss``
   * - 2 FALSE_ALARM
     - ``false_alarm``
   * - 3 RPT_DROP
     - ``rpt_drop``
   * - 4 OVERFLOW
     - ``overflow``
   * - 5 COMMIT_REFUSED
     - ``commit_refused``

An event sets its bit even in a cycle in which software writes 1 to it.
``o_irq`` is a register that follows ``IRQ_STATUS & IRQ_ENABLE`` one cycle
later. A counter read in its increment cycle returns the old value, and a
counter write in its increment cycle leaves it at 1.

The reset values of ``DET_THRESH``, ``DET_PLATEAU``, ``FT_WINDOW`` and
``SMOOTH_THRESH`` are local parameters at the top of ``ane_csr.sv``. They
hold the values of the interface page, which the sync and estimator pages
explain. ``TRACK`` (reset 0x40) goes to ``o_cfg.track`` as it stands,
except that a write of ``MU`` 0 or 1 stores the smallest stable exponent 2
(``TRACK_MU_MIN``), and the sequencer does the per-PPDU latch. The two
update counters, ``CNT_TRACK_SKIP`` and ``CNT_TRACK_HOLD``, set no interrupt
bit. ``CNT_TRACK_SKIP`` counts the pulses on ``i_track_skip``, one per
cycle. ``CNT_TRACK_HOLD`` counts the reader's held cycles from
``i_hold_toggle``, which is bit 0 of the symbol buffer's ``o_hold_cycles``.
A flop keeps the bit's value of the previous cycle, and every cycle in
which the bit differs from it counts one. The count then steps one cycle
after the symbol buffer's, and a count that steps in every cycle is
counted in every cycle.

.. list-table:: Register block ports
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_instance_id``
     - in
     - strap, read in ``INSTANCE``
   * - ``i_psel`` .. ``o_pslverr``
     - in, out
     - APB4, ``i_pprot`` ignored
   * - ``o_cfg``
     - out
     - register settings as ``cfg_t``
   * - ``o_commit_req``, ``i_commit_pending``
     - out, in
     - commit handshake with the sequencer
   * - ``i_carrier_live``, ``i_busy``, ``i_armed``, ``i_commit_refused``
     - in
     - read back in ``CARRIER_LIVE`` and ``STATUS``
   * - ``i_stat``
     - in
     - event pulses for the counters and interrupt bits
   * - ``i_track_skip``
     - in
     - channel update pulses for ``CNT_TRACK_SKIP``
   * - ``i_hold_toggle``
     - in
     - bit 0 of the symbol buffer's held-cycle count, for ``CNT_TRACK_HOLD``
   * - ``o_irq``
     - out
     - interrupt level

Verification
------------

The sequencer testbench plays fine timing, the feeder (random
``i_desc_ready``), the header decoder and the framer. Each found verdict
comes 30 cycles after its RSSI, as in the top level. ``gen.py`` takes the
expected field positions, last samples and header verdicts from the
reference model (``dv/model``), and computes the exact quarter-dB values of
RSSI and SNR in floating point. It also checks the model against the air
interface page's own example of the length rule (399 symbols at CP 1/16,
four streams, M = 16). Ten scenarios run one PPDU each: a good PPDU,
a header timeout with a response one cycle late, a response in the expiry
cycle, a CRC failure, an out-of-range ``n_sym``, an overflow after MLTF2,
a signal loss, a second good PPDU, a good PPDU with a zero RSSI and zero
SINR mantissas (with large and small exponents) on three of its four
streams, and a verdict held back past the overflow of the MLTF4 window.
Twenty more cover midambles, each at its own carrier size, committed
between PPDUs. Ten are good PPDUs with every stream count and every
period: ``n_sym`` a multiple of M (48 with M = 16, 64 with M = 16, 128
with M = 64), equal to M (16), below M (17 with M = 32, 40 with M = 64),
in between (70 with M = 32, 130 with M = 64), 33 with M = 16, whose second
midamble comes right before the last data symbol, and 512 symbols without
midambles. The other ten take the length rule at its limit and one past
it: four streams with M = 16 at each CP (399, 400 and 412 symbols, at 80,
160 and 320 MHz), two streams with M = 32 at CP 1/16 (479) and one stream
with M = 64 at CP 1/4 (505). The PPDU at the limit must be received in
full and the one past it aborted as a bad header (reason 2).
In every scenario that reaches the header gate, ``o_wait_cnt`` must name
the MLTF4 window start from the field table. Directed cases follow for a
PPDU waiting in the acquisition register (its ``o_wait_cnt``, an overflow
while waiting, and a move into its entry when that frees), the overflow of the
fed PPDU, a PPDU held at the header gate while a newer one waits (once with
a verdict, once without), five reports into a blocked report FIFO, a
commit while busy, and refused commits. These are a reserved bandwidth and
a zero mask while idle, a good commit after them, and a commit made while
busy whose shadow mask is cleared while it is pending. A refused commit
must leave the live carrier, give no restart, clear the pending level,
raise ``o_commit_refused`` with its ``o_stat`` pulse and let the detector
arm again. In the held case with a verdict the feeder stops before
the verdict, so MLTF4 is offered and not taken for 20 cycles, and the wait
count must still name its window until the feeder takes it.
Descriptors (kind, ``dsym``, ``mid``, ``last``, start count and offset),
reports (reason, flags, header info, LTF index, total CFO, RSSI and SNR
within 0.25 dB, saturation count, midamble count), abort broadcasts, stale
counts and arming are checked. The ``midamble`` pulse must come exactly in
the cycle after the feeder takes the last MID descriptor of a midamble, and
in no other cycle. For every good PPDU the detector must stay disarmed
with ``i_wr_cnt`` at the last sample and be armed two cycles after it
passes, which checks the last sample with its midambles.

A directed section runs the header timeout at 0, 1, 2, 20 and 300 cycles,
each with a response in the expiry cycle (``i_hdr_done`` itself at 0),
which must be accepted, a response one cycle later, which must end in a
timeout abort and count as stale, and no response, where the detector must
be armed exactly ``HDR_TIMEOUT + 4`` cycles after the request's last beat.
Another section sends windows below the loss limit for two one-stream
PPDUs with two midambles at 80 MHz and a four-stream one at 320 MHz.
``gen.py`` places the MLTF and MID symbols from the reference model and
judges each window end by the rule of the specification. The windows with
N/4 + 1 training samples at both edges of every training region, the one
in its middle, and the one just past the last sample must leave the PPDU
alone, while each window with exactly N/4 training samples and the one on
the last sample must abort it for a signal loss with ``o_loss_arm`` high.
One more run cuts the data symbol that follows the last midamble of a
PPDU at CP 1/16 (``n_sym`` = 33). ``gen.py`` lays windows every N/8
samples with the last one N/8 - 1 samples before the last sample, and
sends those that hold fewer than N/8 samples before the cut. The only
such window reaches 31 samples into the MID symbol and must abort the PPDU
with reason 5. Every PPDU received in the testbench gets a compare on its
last sample before its done.

The update settings are checked in every cycle of the run. The testbench
writes a random value to ``i_cfg.track`` in about one cycle in 150, notes
the value in each cycle with a found verdict, and requires ``o_track`` of
every valid entry to equal the value noted for its PPDU. A directed case
then writes new settings after one PPDU's verdict, runs a second PPDU with
them, and writes again while a third waits in the acquisition register,
so that each PPDU must keep its own settings and the waiting one must keep
those of its verdict, not those at its allocation. The run must have seen
writes while entries were valid and while a PPDU waited, and more than ten
PPDUs whose settings differ from the previous PPDU's. A copy of the
sequencer that takes ``i_cfg.track`` at allocation fails on the waiting
PPDU. The run ends with two PPDUs held by the framer and a reset of one
cycle, after which both entries, the descriptor and report ports and
``o_busy`` must be clear in the first cycle and the detector armed four
cycles later, with the assertions on.

For the held-back verdict the timeout is set to 20,000 cycles, and the
testbench runs its own model of the ingress overflow rule: one sample a
cycle from the HDR window's last sample on, and a pulse on
``i_overflow_wait`` when ``i_wr_cnt - o_wait_cnt`` first reaches 4080. The
wait count must name the held window in every cycle until the abort, the
abort must carry the overflow reason and come at a lag of 4080 to 4088
samples (so below 4096, before the window's first sample is overwritten),
no MLTF4 descriptor may follow, and a good verdict sent after the abort must
count as stale. The sequencer proof (``make formal-sequencer``) shows the
same cover for every input sequence of its harness. The harness finds the
held window from the descriptors alone: MLTF4 is due once the feeder has
taken MLTF3, held if the entry has no header verdict while it is due, and
from the next cycle on ``o_wait_cnt`` must name its start (the MLTF3 start
plus 5N/4) until the feeder takes it or the PPDU is aborted.

In both proofs ``i_cfg.track`` may change in any cycle, while every other
setting stays fixed. The harness keeps the value of each found verdict per
PPDU parity and asserts that an entry gets that value when it becomes
valid and keeps it while it stays valid, and that a PPDU in the
acquisition register holds it too. The copy of the sequencer that takes
``i_cfg.track`` at allocation fails this check within five steps.

Both proofs also cover the midamble rule for every header, so for every
``n_sym``, M and stream count. From MLTF4 on, each DATA or MID descriptor
of a live PPDU must be the one due after the descriptor that the feeder
took before it: the rule of the air interface page, under the header in
the entry at that take, with the kind, ``dsym``, ``mid`` and the offset
step of the field table, and nothing after the last data symbol. The
harness computes the next field on its own, with ``(d + 1) mod M`` and the
stream count's ``n_mid``, and the issuer's registers are tied to it by
invariants. It assumes that the framer requests each header once, so no
request of a PPDU comes after its verdict. A copy of the issuer that steps
from one MID symbol to the next by N + C fails the proof on this check.

The register testbench drives an APB host task. It checks the reset values,
RW and RO behavior with all ones, all zeros and single byte strobes,
PSLVERR on unmapped addresses, the commit pulse and readback, the counters
with every concurrent case of the interface page, W1C with the set-wins
case, the interrupt level and a reset in the middle of traffic followed by
a transfer in the first cycle. For refused commits it checks that
``STATUS`` bit 3 follows ``i_commit_refused`` and ignores writes, that the
``commit_refused`` pulse sets ``IRQ_STATUS`` bit 5 one cycle later and
``o_irq`` one cycle after that, and that the bit keeps the set-wins rule.
``CNT_MIDAMBLE`` must count its own pulse only, leave the other counters
and ``IRQ_STATUS`` alone, and keep a pulse that meets a clearing write.
``TRACK`` is checked for its reset value 0x40, its two fields in ``o_cfg``,
the zero bits between them and its byte strobes, and for writes of ``MU``
0, 1, 2 and 15, which must read back and reach ``o_cfg`` as 2, 2, 2 and 15. ``CNT_TRACK_SKIP`` and
``CNT_TRACK_HOLD`` must count runs of back-to-back events one per cycle,
each its own input only, leave the other counters and ``IRQ_STATUS``
alone, and wrap at 32 bits. ``CNT_TRACK_SKIP`` must also return the old
value to a read in the increment cycle and keep a pulse that meets a
clearing write, which is not checked for ``CNT_TRACK_HOLD``. The testbench
drives ``i_hold_toggle`` from a held-cycle count of its own, which steps in
each cycle that the test marks as held, and the hold counter must match the
number of marked cycles, also while the count's bit 0 stays high between
runs. For the wrap the
testbench loads both counter registers near 2^32 through the hierarchy,
which the simulator reports as a second writer of ``cnt_r``. Two resets of
one cycle follow, with ``PPDU_DONE`` pending and enabled and update pulses
running into them, one released on the reset edge and one held low from
one falling edge to the next. ``o_irq`` must be low from the first cycle
after each, and the status, enable and counters cleared, with the
assertions on.

.. list-table:: Results
   :header-rows: 1

   * - Target
     - Result
   * - ``make test-sequencer``
     - PASS, 20258 checks, 83 PPDUs
   * - ``make test-csr``
     - PASS, 670 checks
   * - ``make formal-sequencer``
     - PASS, both proofs

Both testbenches also pass when built with Verilator 5.052 (``--binary
--timing --assert``), which is the build that measures coverage.

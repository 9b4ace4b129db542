Interface
=========

The block ``ane_ofdmrx`` has one clock, one reset, two AXI4-Stream data
ports, a header request and response pair, a report stream, a debug tap and
an APB4 register port with one interrupt. Everything is synchronous to
``i_clk`` (360 MHz). Three instances of the block share nothing, and each
reads its own instance number from a strap.

Ports
-----

.. list-table:: Clock, reset and strap
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - i_clk
     - in
     - 1
     - clock, 360 MHz
   * - i_rst_n
     - in
     - 1
     - synchronous reset, active low
   * - i_instance_id
     - in
     - 4
     - instance number, static, read back in ``INSTANCE``

.. list-table:: Sample input (AXI4-Stream)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - i_s_tvalid
     - in
     - 1
     - one sample of all four antennas
   * - i_s_tdata
     - in
     - 96
     - antenna ``a`` in bits ``24a+23 .. 24a``, I in the upper 12 bits and Q
       in the lower 12, two's complement
   * - o_s_tready
     - out
     - 1
     - high outside reset, low from the second cycle of reset through the
       first cycle after it

The front end delivers the sample rate of the carrier, which is 2, 4 or 8
samples in every 9 clock cycles at 80, 160 or 320 MHz. The block never drops
a sample that it has accepted. Antennas outside the active mask are ignored.

.. list-table:: Soft-bit output (AXI4-Stream)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - o_llr_tvalid
     - out
     - 1
     - beat valid
   * - o_llr_tdata
     - out
     - 384
     - 48 soft bits of 8 bits, soft bit ``j`` of the beat in bits
       ``8j+7 .. 8j``
   * - o_llr_tkeep
     - out
     - 48
     - one bit per soft bit
   * - o_llr_tuser
     - out
     - 24
     - beat fields, below
   * - o_llr_tlast
     - out
     - 1
     - end of a PPDU
   * - i_llr_tready
     - in
     - 1
     - backpressure from the decoder

.. list-table:: LLR TUSER fields (``llr_user_t``)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - stream
     - spatial stream of the beat
   * - 2
     - first_beat
     - first beat of this stream in this symbol
   * - 3
     - last_beat
     - last beat of this stream in this symbol
   * - 4
     - first_sym
     - the beat belongs to data symbol 0
   * - 5
     - last_sym
     - the beat belongs to the PPDU's last data symbol
   * - 6
     - abort
     - abort beat, below
   * - 14:7
     - ppdu
     - PPDU number
   * - 23:15
     - dsym
     - data symbol index

A stream's soft bits for one data symbol are its data tones in ascending
tone order, each tone's bits in transmitted order (air interface page). They
fill beats of 48 from soft bit 0 upwards, so a stream needs
``ceil(n_data * m / 48)`` beats a symbol (for example 10 beats for BPSK at
80 MHz and 464 beats for 4096-QAM at 320 MHz). Within a symbol the beats go
round robin over the active streams, exactly in the order stream 0 beat 0,
stream 1 beat 0, up to stream ``n_ss - 1`` beat 0, then stream 0 beat 1,
and so on. Symbols follow in order. ``o_llr_tkeep`` is all ones except on a
stream's last beat in a symbol, where its low ``n mod 48`` bits are set (all
ones if that is zero). ``o_llr_tlast`` marks the last beat of the PPDU's last
symbol (the last stream's last beat).

When a PPDU is aborted after at least one of its beats has left, the block
sends one abort beat: ``abort`` set, ``tkeep`` zero, ``tdata`` zero, stream
0, the PPDU number, and ``tlast`` set. Beats of the PPDU not yet sent are
dropped. A PPDU aborted before its first beat puts out nothing. A reset
closes nothing, and the decoder sees the next PPDU's ``first_sym`` beat
instead. The port follows AXI4-Stream rules, so ``tdata``, ``tkeep``,
``tuser`` and ``tlast`` are stable while ``tvalid`` is high and
``tready`` low.

.. list-table:: Header request (AXI4-Stream) and response
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - o_hdr_req_tvalid
     - out
     - 1
     - beat valid
   * - o_hdr_req_tdata
     - out
     - 384
     - 48 soft bits of the HDR symbol, packed like the soft-bit output
   * - o_hdr_req_tkeep
     - out
     - 48
     - valid soft bits of the last beat
   * - o_hdr_req_tlast
     - out
     - 1
     - last beat of the request
   * - o_hdr_req_tuser
     - out
     - 8
     - PPDU number
   * - i_hdr_req_tready
     - in
     - 1
     - backpressure from the header decoder
   * - i_hdr_rsp_valid
     - in
     - 1
     - response valid
   * - i_hdr_rsp_ppdu
     - in
     - 8
     - PPDU number of the request answered
   * - i_hdr_rsp_crc_ok
     - in
     - 1
     - the CRC passed
   * - i_hdr_rsp_info
     - in
     - 32
     - header bits 31:0 as decoded
   * - o_hdr_rsp_ready
     - out
     - 1
     - high outside reset, low from the second cycle of reset through the
       first cycle after it

A header request carries the HDR symbol's data tones, one BPSK soft bit each
in ascending tone order: 464, 928 or 1856 soft bits in 10, 20 or 39 beats.
Only one request is outstanding at a time. The decoder must answer within
``HDR_TIMEOUT`` cycles (reset value 1440, 4 us) of the request's last beat
being accepted. The specification's response bound is 6650 cycles (18.5 us),
and ``HDR_TIMEOUT`` must not be set above it. Up to the bound a verdict
never delays the MLTF4 window. A later one first holds the feeder, then
lets the ingress buffer overflow (about 10,100 cycles at 2048 points), and
past the end of a short PPDU its power drop is taken for a PPDU cut short,
because the PPDU's length is not yet known. Counted exactly, the timeout expires ``HDR_TIMEOUT + 1``
cycles after the cycle in which that beat is accepted, and a response in the
expiry cycle is still accepted. A response with another PPDU number is
dropped and counted as stale. A
request that has started is always completed. If its PPDU is aborted
meanwhile, the rest of the request carries zero soft bits, and its response
is dropped by its PPDU number.

.. list-table:: Report stream (AXI4-Stream)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - o_rpt_tvalid
     - out
     - 1
     - one report per PPDU
   * - o_rpt_tdata
     - out
     - 256
     - report record, below
   * - i_rpt_tready
     - in
     - 1
     - reader ready

.. list-table:: Report record (``report_t``)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ppdu
     - PPDU number
   * - 11:8
     - kind
     - 0 for a PPDU report
   * - 15:12
     - reason
     - 0 received, 1 CRC failed, 2 header field out of range, 3 header
       timeout, 4 overflow, 5 signal lost
   * - 23:16
     - flags
     - bit 0 header CRC passed, bit 1 header fields valid, bit 2 aborted,
       bit 3 integer CFO offset applied
   * - 55:24
     - hdr_info
     - header bits 31:0 as decoded (zero if none), the midamble period in
       bits 18:17 and the LDPC fields in 31:19 (air interface page)
   * - 71:56
     - rssi_qdb
     - RSSI in quarter dB, ``4 * 10 log10(P)`` with ``P`` the mean power per
       sample summed over the active antennas in squared 12-bit LSBs, over
       the last block of N samples that the ingress buffer completed before
       the second LTF peak was confirmed (it lies in the preamble), clipped to 0 and zero when ``P`` is zero
   * - 103:72
     - snr_qdb
     - per-stream SINR of the MIMO weight pass, the linear mean over the
       occupied tones, in quarter dB, stream ``i`` in bits
       ``72+8i+7 .. 72+8i``, clipped to 0 .. 63.75 dB, zero for absent streams
   * - 135:104
     - cfo
     - total CFO as ``round(f / fs * 2^32)``, positive for a received carrier
       above nominal, integer offset included
   * - 167:136
     - ltf_cnt
     - sample count of ``T0``, counting accepted samples from 0, the first
       sample accepted after reset, modulo 2^32
   * - 183:168
     - sat_count
     - soft bits saturated in the PPDU, the header request's included
       (saturating count)
   * - 191:184
     - mid_count
     - midambles received in the PPDU (counted as in ``CNT_MIDAMBLE``)
   * - 255:192
     - reserved
     - zero

Reports go through a four-entry FIFO. When it is full, a new report is
dropped and counted in ``CNT_RPT_DROP``, so the reader never stalls the
receiver. A false alarm gives no report.

.. list-table:: Debug tap
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - o_dbg_valid
     - out
     - 1
     - one corrected tone, when ``CTRL.DBG_EN`` is set
   * - o_dbg_data
     - out
     - 160
     - ``dbg_t``: PPDU number (7:0), kind (10:8), dsym (19:11), tone
       (31:20, signed), then stream ``i`` as 16-bit I and Q at bits
       ``32+32i+31 .. 32+32i`` (I upper)

The tap shows each data tone of HDR and DATA symbols after pilot tracking,
on the Q8 grid of the specification. It has no backpressure.

.. list-table:: APB4 and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - i_psel, i_penable, i_pwrite
     - in
     - 1
     - APB4 control
   * - i_paddr
     - in
     - 12
     - byte address, word aligned
   * - i_pwdata
     - in
     - 32
     - write data
   * - i_pstrb
     - in
     - 4
     - byte strobes
   * - i_pprot
     - in
     - 3
     - ignored
   * - o_prdata
     - out
     - 32
     - read data
   * - o_pready
     - out
     - 1
     - high outside reset (no wait states), low from the second cycle of
       reset through the first cycle after it
   * - o_pslverr
     - out
     - 1
     - unmapped address
   * - o_irq
     - out
     - 1
     - level, ``IRQ_STATUS & IRQ_ENABLE`` non-zero, registered

Registers
---------

Registers are 32 bits wide. Unmapped addresses answer with PSLVERR and read
zero. Writes to read-only registers are ignored without error. Byte strobes
select the bytes that a write changes in the RW registers and in
``IRQ_STATUS``. Any write to a counter clears all of it, whatever its
strobes. Fields not listed read zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - 0x414E4558
   * - 0x004
     - VERSION
     - RO
     - 0x00010005, release 1.0.5 (major in bits 31:16, minor in 15:8,
       patch in 7:0)
   * - 0x008
     - INSTANCE
     - RO
     - 3:0 the ``i_instance_id`` strap
   * - 0x00C
     - STATUS
     - RO
     - 0 BUSY (a PPDU in flight or waiting), 1 COMMIT_PENDING, 2 ARMED,
       3 COMMIT_REFUSED (the last commit was refused, section Carrier
       commit)
   * - 0x010
     - CTRL
     - RW
     - 0 ENABLE (0), 1 SMOOTH_OFF (0), 2 DBG_EN (0)
   * - 0x014
     - COMMIT
     - RW
     - 0 a write of 1 requests a commit, reads 1 while it is pending
   * - 0x018
     - CARRIER
     - RW
     - 1:0 BW, 0 = 80, 1 = 160, 2 = 320 MHz, 3 reserved (0), 7:4 ANT_MASK
       (0xF), shadow copy
   * - 0x01C
     - CARRIER_LIVE
     - RO
     - live copy of CARRIER, same layout (0xF0, 80 MHz with all four
       antennas)
   * - 0x020
     - DET_THRESH
     - RW
     - 15:0 packet-detector threshold, ``abs(C) / P`` in Q16 (0x8000)
   * - 0x024
     - DET_PLATEAU
     - RW
     - 7:0 plateau length in units of N/128 samples (24)
   * - 0x028
     - FT_WINDOW
     - RW
     - 11:0 fine-timing search window in units of N/64 samples (77)
   * - 0x02C
     - HDR_TIMEOUT
     - RW
     - 15:0 header response bound in cycles (1440)
   * - 0x030
     - LOSS_SHIFT
     - RW
     - 3:0 signal loss below ``RSSI >> LOSS_SHIFT`` (3), where the RSSI is
       the linear mean power per sample, so each step is 3.01 dB. The power
       is judged over windows of N samples in steps of N/8, up to the last
       window that ends by the PPDU's last sample, leaving out windows with
       more than N/4 samples of MLTF or MID symbols. A cut of
       ``(9/8 - 2^-LOSS_SHIFT) N`` samples or more at the end of a PPDU
       received at the RSSI's power is caught (N at the reset value)
   * - 0x034
     - SMOOTH_THRESH
     - RW
     - 15:0 smoothing is bypassed when the LTF1 ramp coherence is below ``1 - SMOOTH_THRESH / 2^16`` (0x3333)
   * - 0x038
     - LLR_SHIFT
     - RW
     - 3:0 soft-bit scale (4), applied to the header request's soft bits as
       to the data's
   * - 0x03C
     - TRACK
     - RW
     - 0 UPDATE_EN (0), 7:4 MU (4), 2 to 15, decision-directed channel
       update with step ``2^-MU``, taken per PPDU (section Channel update
       settings)
   * - 0x040
     - IRQ_STATUS
     - W1C
     - 0 PPDU_DONE, 1 ABORT, 2 FALSE_ALARM, 3 RPT_DROP, 4 OVERFLOW,
       5 COMMIT_REFUSED (0)
   * - 0x044
     - IRQ_ENABLE
     - RW
     - same bits (0)
   * - 0x080
     - CNT_DETECT
     - RO, WC
     - packet detections
   * - 0x084
     - CNT_PPDU_OK
     - RO, WC
     - PPDUs received to the end
   * - 0x088
     - CNT_FALSE_ALARM
     - RO, WC
     - false alarms
   * - 0x08C
     - CNT_HDR_CRC
     - RO, WC
     - CRC failures
   * - 0x090
     - CNT_HDR_RANGE
     - RO, WC
     - header fields out of range
   * - 0x094
     - CNT_HDR_TIMEOUT
     - RO, WC
     - header timeouts
   * - 0x098
     - CNT_OVERFLOW
     - RO, WC
     - overflows
   * - 0x09C
     - CNT_SIG_LOSS
     - RO, WC
     - PPDUs cut short
   * - 0x0A0
     - CNT_RPT_DROP
     - RO, WC
     - reports dropped
   * - 0x0A4
     - CNT_HDR_STALE
     - RO, WC
     - header responses dropped because they match no outstanding request
       (after a timeout, for a PPDU aborted meanwhile, or with no request
       outstanding)
   * - 0x0A8
     - CNT_MIDAMBLE
     - RO, WC
     - midambles received, each counted when the feeder takes the window of
       its last MID symbol, unless the PPDU has been aborted
   * - 0x0AC
     - CNT_TRACK_SKIP
     - RO, WC
     - tones that the channel update's gate skipped in an updated data
       symbol, one count per skip pulse of the updater
   * - 0x0B0
     - CNT_TRACK_HOLD
     - RO, WC
     - cycles in which the symbol buffer reader held a data tone until its
       refresh from the previous symbol was written

Counters are 32 bits and wrap. Reading leaves them unchanged and any write
(WC) clears them. Each counter counts at most one event a cycle. The sync
page explains how the detector and fine-timing reset values were chosen,
and the estimator page the smoothing threshold.

Channel update settings
-----------------------

``TRACK`` switches the decision-directed channel update of the
specification on (``UPDATE_EN``) and sets its step exponent ``MU``, from 2
to 15. A write of 0 or 1 to ``MU`` stores 2, which reads back, because a
larger step makes the update diverge (specification, Decision-directed
channel update). Bits 3:1 and 31:8 read zero and ignore writes. The reset
value 0x40 leaves the update off with ``MU`` at 4.

A PPDU takes the value of ``TRACK`` in the cycle in which fine timing
confirms it, which is also the cycle in which it gets its PPDU number, and
keeps that value until its last soft bit has left, or until its abort has
been handled. A write to ``TRACK`` therefore never changes a PPDU in
flight, nor one that waits for a free context entry. The next PPDU that is
confirmed after the write takes the new value. For example, with PPDU 6 in
its data symbols and ``TRACK`` at 0x40, a write of 0x71 leaves PPDU 6 without
the update, and PPDU 7, confirmed later, runs the update with ``MU`` = 7.

Software cannot see the confirmation cycle. A write made while the block is
enabled and a detection is being confirmed can reach that PPDU or only the
next one, depending on which comes first by a cycle.

Carrier commit
--------------

``CARRIER`` is a shadow register. Software writes it and then writes 1 to
``COMMIT``. The block copies the shadow value to the live settings
(``CARRIER_LIVE``) as soon as no PPDU is in flight or waiting and no
detection is being confirmed, and restarts the packet detector. Until then
``COMMIT`` reads 1 and the detector stays disarmed. A driver therefore
writes ``CARRIER`` and ``COMMIT`` and polls ``COMMIT`` until it reads 0.
Every read that follows the write to ``COMMIT`` and returns 0 comes after
the commit has been done, so ``CARRIER_LIVE`` and ``STATUS.COMMIT_REFUSED``
read in the same or a later transfer give its outcome.

A commit is refused when the shadow value it would copy has the reserved
bandwidth (``BW`` = 3) or no antenna (``ANT_MASK`` = 0). The refusal takes
the place of the copy, in the same cycle, and then:

- ``CARRIER_LIVE`` keeps its value and the packet detector is not
  restarted.
- ``COMMIT`` returns to 0, and the detector is armed again as after any
  commit.
- ``STATUS.COMMIT_REFUSED`` reads 1 from the same cycle on.
- ``IRQ_STATUS.COMMIT_REFUSED`` is set one cycle later, and ``o_irq``
  rises one cycle after that if the bit is enabled.
- ``CARRIER`` keeps the refused value, so software can read it back.

``STATUS.COMMIT_REFUSED`` is the outcome of the last commit, not a sticky
error. It is cleared only by the next commit that is copied, in the cycle in
which ``CARRIER_LIVE`` changes, and by reset. Writes to ``STATUS`` do not
clear it. ``IRQ_STATUS.COMMIT_REFUSED`` is sticky like every interrupt bit:
each refused commit sets it, and a write of 1 clears it.

For example, with ``CARRIER_LIVE`` at 0xF0 (80 MHz, four antennas), a write
of 0x03 to ``CARRIER`` and of 1 to ``COMMIT`` leaves ``CARRIER_LIVE`` at
0xF0, ``CARRIER`` at 0x03, ``STATUS`` bit 3 set and ``IRQ_STATUS`` bit 5
set. A following write of 0x32 to ``CARRIER`` (320 MHz, antennas 0 and 1)
and of 1 to ``COMMIT`` sets ``CARRIER_LIVE`` to 0x32 and clears ``STATUS``
bit 3, while ``IRQ_STATUS`` bit 5 stays set until it is written with 1.

Interrupts
----------

``o_irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set,
registered, so it follows the status one cycle later. Every bit is set by
its event and cleared by a write of 1. An event sets its bit even in a cycle
in which software writes 1 to it.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - PPDU_DONE
     - a PPDU received to the end (``CNT_PPDU_OK`` counts it)
   * - 1
     - ABORT
     - an abort for a CRC failure, a header field out of range, a header
       timeout, an overflow or a signal loss
   * - 2
     - FALSE_ALARM
     - a detection that fine timing did not confirm
   * - 3
     - RPT_DROP
     - a report dropped because the report FIFO was full
   * - 4
     - OVERFLOW
     - an abort for an overflow (also sets ABORT)
   * - 5
     - COMMIT_REFUSED
     - a refused carrier commit (section Carrier commit)

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A commit while a PPDU is in flight or waiting
     - the commit stays pending (``COMMIT`` reads 1) and the detector stays
       disarmed until the block is idle, then the live settings change in
       one cycle
   * - A second commit while one is pending
     - merged, and the copy takes the shadow value of its own cycle
   * - A write to ``CARRIER`` while a commit is pending
     - the new value is the one copied, and it alone decides whether the
       commit is refused
   * - A commit whose copied ``CARRIER`` has ``BW`` = 3 or ``ANT_MASK`` = 0
     - refused, the live settings stay, ``COMMIT`` returns to 0,
       ``STATUS.COMMIT_REFUSED`` and ``IRQ_STATUS.COMMIT_REFUSED`` are set
       (section Carrier commit)
   * - A header response in the cycle in which the timeout expires
     - the response is accepted and the timeout does not fire
   * - A header response that matches no outstanding request (after a
       timeout, for a PPDU aborted meanwhile, or with no request
       outstanding)
     - dropped, counted in ``CNT_HDR_STALE``
   * - A counter read in the cycle in which it increments
     - the read returns the value before the increment
   * - A counter write in the cycle in which it increments
     - the counter is cleared and the event is counted, so it reads 1
   * - A write to ``TRACK`` while PPDUs are in flight or waiting
     - those PPDUs keep the value they took when confirmed, and the next
       PPDU confirmed after the write takes the new value (section Channel
       update settings)
   * - A write of 1 to an ``IRQ_STATUS`` bit in the cycle in which its
       event sets it
     - the bit stays set
   * - A report while the report FIFO is full
     - the report is dropped and counted
   * - Clearing ``ENABLE`` during a PPDU
     - the PPDU finishes normally and no new detection is armed. A
       detection that fine timing is confirming is still confirmed and
       received.

The order in which two PPDUs' reports appear follows the order in which the
PPDUs end. Otherwise, no ordering between ports is promised beyond what is
written above.

Reset
-----

During reset every output valid is low and ``o_irq`` is low. Every register
returns to its reset value and the counters to zero.

The three readies (``o_s_tready``, ``o_hdr_rsp_ready`` and ``o_pready``) are
driven from flops that load ``i_rst_n``, so that no path runs from the reset
pin to an output port. Each ready therefore falls at the first clock edge of
reset and rises at the first edge after it. A transfer in the first cycle of
reset completes and is lost with everything else that the reset clears, as
if it had arrived just before the reset. From the second cycle of reset
through the first cycle after it no port accepts a transfer. The second cycle
after reset accepts a sample, a header response and the access phase of an
APB transfer, so an APB transfer whose setup phase falls in the first cycle
after reset has no wait state.

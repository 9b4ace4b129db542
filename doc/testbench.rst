Top-level testbench
===================

The top-level testbench ``tb_ane_ofdmrx`` plays one case of the reference
model through the whole receiver and checks every port against the model's
expected files. It is written from the interface page, the air interface page
and the file formats of the verification page, and it sees the design only
through the ports of ``ane_ofdmrx``. It runs under the simulator and
under Verilator 5.052 (see below) and uses no UVM and no
``randomize()``. Random choices come from ``$urandom`` under the run's seed.

Structure
---------

The testbench instantiates the block with every port connected by name and
surrounds it with one model per port. They share the expected values and
the running counts through ``ane_tb_pkg``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``ane_tb_pkg.sv``
     - loading of the case files, the PPDU table, the header CRC and
       whitening sequence, the sign comparison, check and error counts
   * - ``ane_tb_frontend.sv``
     - front end, plays ``samples.hex``
   * - ``ane_tb_hdr_decoder.sv``
     - header decoder, answers header requests
   * - ``ane_tb_llr_sink.sv``
     - LDPC decoder, takes the soft-bit stream
   * - ``ane_tb_rpt_sink.sv``
     - report reader
   * - ``ane_tb_dbg_tap.sv``
     - debug tap reader
   * - ``ane_tb_targets.sv``
     - target monitor under ``+TARGETS``: weight time, latency, dropped
       samples, delivered beats and the wrong signs of each symbol
   * - ``ane_tb_mid_pkg.sv``
     - each PPDU's midamble period, midamble count and sample positions,
       from its header
   * - ``ane_tb_midamble.sv``
     - midamble monitor: weight time of every midamble pass under
       ``+TARGETS``, ``mid_count`` of every report, ``CNT_MIDAMBLE`` and
       the tap EVM per block of 32 data symbols
   * - ``block_evm.py``
     - prints the block EVM of two runs of one channel side by side
   * - ``track_compare.py``
     - compares the tap EVM of runs of one channel with the channel update
       set differently, for the update's benefit and static-channel tests
   * - ``tb_ane_ofdmrx.sv``
     - clock, reset, APB host, the two test flows, assertions, watchdog
   * - ``tb.f``, ``files.f``
     - the testbench files, and the design's lists followed by ``tb.f``
   * - ``verilator.mk``, ``ane_tb_main.cpp``
     - the Verilator targets and the main of the Verilator build

The clock period is two time units. The design and the models carry no
time scale, so cycles are the only unit that the logs use.

Models
------

**Front end.** It streams ``samples.hex`` with ``$fscanf``, one line a cycle,
``repeat`` times back to back. During reset it already presents the first
line that holds a sample, so that the first cycle after every reset carries
a sample. The leading idle lines that this skips do not change the sample
count. Every sample presented outside reset must find ``o_s_tready`` high,
and a dropped sample is an error.

**Header decoder.** It collects each request, checks the beat count (10, 20
or 39), the TKEEP of every beat and a constant TUSER, undoes the whitening
with S7, adds the repeats of each of the 48 header bits, takes the sign and
checks the CRC. The decoded header must equal the one sent, and the request's
soft bits are compared with the model's HDR line like a DATA symbol. The
answer carries the request's PPDU number and goes out ``HDR_LATENCY`` cycles
after the last beat, unless the case gives the PPDU its own latency in
``ppdu.txt``, counted from the cycle in which the last beat is accepted to
the answer's first cycle. Such a PPDU is never answered, answered late, or
answered in a given cycle around the timeout. A late answer without a given
cycle is timed to arrive while the next PPDU's request is outstanding. An
answer is late when it comes more than ``HDR_TIMEOUT + 1`` cycles after the
beat, with the PPDU's own ``HDR_TIMEOUT`` where the case writes one.
Answers go out in the order in which they fall due. A late answer is counted
as stale when it is handed over and is not kept for the report check. A
second request while an on-time answer is still due is an error unless
``HDR_LATENCY`` exceeds the header timeout.

The header request also tells the testbench which PPDU of the case a PPDU
number stands for: it is the latest PPDU sent whose ``T0`` the front end has
passed. A PPDU that the block misses therefore shows as one error, and the
later PPDUs are still checked against the right expected values. Numbers
that never made a request are taken in order.

**LDPC sink.** ``i_llr_tready`` is high in ``LLR_READY_PCT`` percent of the
cycles, and with ``LLR_STALL_PER_MILLE`` a stall of ``LLR_STALL_CYCLES``
cycles starts in that many cycles per thousand. A case can also ask for one
stall of ``llr_hold_cycles`` that starts when the front end has played
``llr_hold_at`` samples. After that stall the sink measures the recovery
until the next TLAST or abort beat. It prints the cycles from the release to
the first beat, the beats and idle cycles (ready and no TVALID) up to that
beat, the offset of the last idle cycle, after which the stream ran at full
rate, and the beats in each 256-cycle block. Every accepted beat is
checked against the position the interface page gives for it: PPDU number,
data symbol, stream in round-robin order, ``first_beat``, ``last_beat``,
``first_sym``, ``last_sym``, TKEEP and TLAST. An abort beat must have TKEEP
and TDATA zero, stream 0, TLAST set, and belong to an open PPDU that the case
allows to end with a reason other than 0. A reset closes the open PPDU
without a check.

**Sign comparison.** The soft bits of every DATA symbol and stream, and of
every header request, are compared with the model's line in ``llr.txt``. A
soft bit of 0 is the specification's rounding of a value within 0.5 of zero,
and under ``LLR = ln(P(b = 0) / P(b = 1))`` it favours neither bit. A design
0 therefore never counts as a wrong sign, and the model leaves its own soft
bits that round to 0 out of the sure set. When a symbol has a wrong sign or
a design 0 among its sure bits, the testbench prints both counts. The
hard-decision count against the bits sent reads a 0 as bit 0.

The same line marks the sure soft bits whose unsaturated value in the model
is at least twice the limit (254). The design must put out +-127 there,
because the specification saturates the rounded soft bit to +-127. The factor
of two leaves room for the design's SINR and equalizer errors. A soft bit of
-128 is outside the specification's range and is always an error.

Both bounds are one in a thousand of a count that the model takes over the
whole case: ``sure_mismatch_max`` of ``sure_bits`` (the sure soft bits of
every HDR and DATA line) and ``sat_mismatch_max`` of ``sat_bits``. An
aborted PPDU delivers only its first symbols, or nothing when the abort
comes before its header request, so the testbench scales each bound by the
share of its count (times ``repeat``) that it compared. For example,
``test-top_overflow_80`` compares 56608 of the model's 340576 sure soft bits
and allows 56 of the wrong sign, where the whole case would allow 340, and
55680 of 339648 soft bits at twice the limit with 55 left unsaturated
instead of 339. When every PPDU with DATA lines ends with reason 0 and the
run has no abort beat and no reset, the testbench must compare every soft
bit at twice the limit, and every sure soft bit as well if every PPDU made
its header request. No run may compare more than the model's count.

**Report reader.** ``i_rpt_tready`` is high in ``RPT_READY_PCT`` percent of
the cycles. When the summary sets ``rpt_hold``, it stays low until the front
end has played the file and the soft-bit stream is idle. Each report is
checked as below. Under ``+SNR_PRINTED_ONLY`` the SNR of each present stream
is printed next to the model's and not checked, for cases in which the
design's ``T0`` may sit on another path than the model's.

**Second outcome.** A PPDU can carry a second allowed reason in ``ppdu.txt``
(the stall cases allow an overflow). Its report decides which of the two
applies, and from then on the beat checks, the TLAST count and the counters
hold it to that reason. Its soft bits are compared with the model as long as
it is not aborted, and a symbol cut short on the tap by its abort is printed,
not counted as an error.

**Debug tap.** ``CTRL.DBG_EN`` is set in every traffic test. Within a symbol
the tap must show data tones only, in ascending order, and every data tone
once. The EVM against the ideal points is summed over the DATA tones of the
received PPDUs and the present streams, as the verification page defines it.
It is bounded twice, by the model's EVM and, where the summary gives
``evm_ideal_limit_db``, by the ideal-timing model's EVM, each plus 0.5 dB.
Under ``+TAP_EVM_PRINTED_ONLY`` the first bound is printed and not
checked, for runs whose EVM a comparison of runs judges. The distance to the model's own equalized tones and the EVM of the HDR
symbols are printed, but not bounded. The model's equalized tones come
saturated to 16 bits, as the tap's are, and the testbench saturates them
again as they are loaded. With ``+TAP_DETAIL`` the tap also
prints the EVM of every DATA symbol over the tones below and above DC,
next to the model's. With ``+TAP_DUMP=file`` it writes every DATA tone of
the received PPDUs to the file, one line per tone: case index, data symbol,
tone, then I and Q of streams 0 to 3.

**Target monitor.** Under ``+TARGETS`` it measures the weight time and the
latency of every PPDU as the verification page defines them and checks
them against their limits. Three options change what it checks.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``+TARGETS_TIMING_REPORT``
     - weight time and latency are printed and not checked
   * - ``+TARGETS_LATENCY_REPORT``
     - the latency is printed and not checked, the weight time still is
   * - ``+SYMBOL_SURE_PER_MILLE=n``
     - bounds the sure soft bits of the wrong sign of each symbol and
       stream (table below), and the run fails if no symbol was compared

The per-symbol bound is there because a fault that overwrites the tones of
one symbol hides in the run's total. For example, 20 tones of one symbol
flipped in a copy of the design gave 198 wrong signs against a bound of 92
for that symbol in ``test-top_two_lane_ready_320``, while the run's bound
was 1695. The monitor samples the package's counts once a cycle, so two
comparisons that end in the same cycle are judged together as one group.

The header pass is timed like the MIMO pass, but only printed, because
the specification bounds the header request that follows it, not the pass
itself. The header time runs from the last sample of the second LTF copy,
the last training sample that the pass needs, to the rise of the
header-pass flag (``wflag.hdr_done``) of the PPDU's bank, and a rising flag
belongs to the latest LTF2. The monitor also prints the margin from the flag
to the HDR's last sample, which is negative when the HDR read waits at its
gate. It checks that every received PPDU has its flag, on the bank of its
PPDU number, that no flag rises without a new LTF2, and that a MIMO-pass
flag rises only on a bank whose header-pass flag is set
(``a_mimo_after_header``).

.. list-table::
   :header-rows: 1

   * - Make target
     - FFT size
     - Header time (cycles)
     - Margin to the HDR's last sample
   * - ``test-top_targets_80``
     - 512
     - 909
     - 1971
   * - ``test-top_targets_160``, ``test-top_targets_4x4``
     - 1024
     - 1650 to 1651
     - 1229 to 1230
   * - ``test-top_targets_320``
     - 2048
     - 4367
     - -1487
   * - ``test-top_throughput_short``
     - 2048
     - 4369
     - -1489

Within a test the header time is the same for every PPDU and CP to within
one cycle. The weight former has since gained one stage, which ends the
header pass one cycle later. On that RTL ``test-top_targets_80``, ``_160``
and ``_320`` give header times of 910, 1651 to 1652 and 4368 cycles, with
margins of 1970, 1228 to 1229 and -1488. At 2048 points the HDR window leaves the FFT about N/2 + 32
cycles after its last sample, so the read waits about 430 cycles at its
gate, and the specification's header timing includes that wait.

The midamble passes are timed by ``ane_tb_midamble.sv`` under the same
plusargs. The weight time of midamble ``j`` runs from the last sample of its
last MID symbol to the cycle in which the midamble-pass count of the PPDU's
bank (``wflag.mid_done``) reaches ``j``. Its limit is one data symbol period
at the PPDU's CP, as for the MIMO pass. A count that rises belongs to the
latest midamble ``j`` whose last sample has arrived and that has no pass yet.
The monitor checks that every midamble of a received PPDU has its pass, on
the bank of its PPDU number, that no pass comes without a midamble, and that
a count only rises by one or returns to zero. The target monitor places each
data symbol after the midambles before it, so the first data symbol after a
midamble has its latency checked like every other.

**APB host.** ``apb_write`` and ``apb_read`` run a setup and an access phase,
drive a random PPROT, require PREADY in the access phase and compare PSLVERR
with the expected value. A read after a write expects the value that the
interface page says the register stores (``stored_value``), so ``TRACK``
written with ``MU`` 0 or 1 must read back ``MU`` 2.

Checks and bounds
-----------------

.. list-table::
   :header-rows: 1

   * - Check
     - Bound
   * - Sure soft bits of the wrong sign, summed over the run (a design 0
       is of neither sign)
     - ``sure_mismatch_max`` of the summary (one in a thousand), times
       ``repeat`` and the share of ``sure_bits`` compared
   * - The same in each symbol and stream, under
       ``+SYMBOL_SURE_PER_MILLE=n``
     - n per mille of the symbol's sure soft bits, plus 4
   * - Hard-decision errors against the bits sent
     - twice the model's errors plus the bound above
   * - Soft bits at twice the limit in the model that the design does not
       saturate, summed over the run
     - ``sat_mismatch_max`` of the summary (one in a thousand), times
       ``repeat`` and the share of ``sat_bits`` compared
   * - DATA soft bits of -128
     - none
   * - EVM of the DATA tones on the tap
     - ``evm_limit_db`` (the model's EVM plus 0.5 dB)
   * - The same EVM, when the summary gives ``evm_ideal_limit_db``
     - ``evm_ideal_limit_db`` (the ideal-timing model's EVM plus the case's
       ``ideal_margin_db``, 0.5 dB by default)
   * - Report ``ltf_cnt``
     - the line's ``t0_tol`` samples from the model's ``T0``, plus the
       samples of the earlier passes
   * - Report ``ltf_cnt``, when the summary gives ``t0_truth_early``
     - from ``t0_truth_early`` samples before to ``t0_truth_late`` samples
       after the true first path of ``ppdu.txt``
   * - Report ``cfo`` (modulo 2^32)
     - the line's ``cfo_tol``
   * - Report ``rssi_qdb``
     - ``rssi_tol_qdb``
   * - Report ``snr_qdb`` of each present stream, received PPDUs only
     - ``snr_tol_qdb``, the model's value clipped to 0 .. 255, unless
       ``+SNR_PRINTED_ONLY``; absent streams read 0
   * - Report ``ppdu``, ``kind``, ``reason``, ``reserved``
     - exact; one report per PPDU number, and the numbers from 0 after
       reset with no gap, in any order (reports follow the order in which
       PPDUs end)
   * - Report flags and ``hdr_info``
     - aborted bit set exactly when the reason is not 0, both header bits
       set when received and clear after a CRC failure or a timeout, only
       the CRC bit set after a header out of range, CRC bit and info equal
       to the decoder's on-time answer, info zero after a timeout
   * - Reports and PPDUs closed at the end
     - every PPDU sent has a report (the first four only when the reader is
       held), every PPDU that ends in neither an overflow nor a signal loss
       a header request, every received PPDU its TLAST, no PPDU whose beats
       have started is left open, and a PPDU whose header is out of range
       has no beat
   * - Counters at the end
     - ``CNT_PPDU_OK``, ``CNT_HDR_CRC``, ``CNT_HDR_RANGE``, ``CNT_SIG_LOSS``,
       ``CNT_HDR_TIMEOUT`` and ``CNT_OVERFLOW`` equal the PPDUs of each
       reason, ``CNT_HDR_STALE`` the late answers handed over,
       ``CNT_RPT_DROP`` the reports not delivered (and ``IRQ_STATUS.RPT_DROP``
       set if any), ``CNT_DETECT`` at least the PPDUs sent; a counter keeps
       its value when read and reads 0 after a write
   * - Report ``mid_count``
     - ``floor((n_sym - 1) / M)`` of the header for a received PPDU, 0
       after a CRC failure, a header out of range or a timeout, and after
       an overflow or a signal loss at most the midambles whose window
       before the last MID symbol had ended when the report arrived (the
       feeder takes the last MID symbol only after that window)
   * - ``CNT_MIDAMBLE`` at the end, when the summary gives ``midambles``
     - the sum of the reports' ``mid_count`` (at least that sum when a
       report was dropped). When every PPDU ended with the reason of its
       line, the received PPDUs' sum equals ``midambles`` times ``repeat``
   * - Status and interrupt at the end
     - ``STATUS`` reads ARMED only, ``PPDU_DONE`` is set, ``o_irq`` is high,
       and both clear after a write of 1 to ``PPDU_DONE``
   * - Overflow status at the end, when a PPDU ended in an overflow
     - ``IRQ_STATUS`` has ``ABORT`` and ``OVERFLOW`` set. When the summary
       gives ``irq_enable``, ``o_irq`` was high during the run and is high
       at the end, and it falls after a write of 1 to both bits
   * - ``CNT_TRACK_SKIP`` and ``CNT_TRACK_HOLD`` at the end, in a case
       without ``track.txt``
     - both 0
   * - ``CNT_TRACK_SKIP`` at the end, in a case with ``track.txt``
     - the model's gated tones (``skipped``) summed over the PPDUs times
       ``repeat``, within the sum of their ``near`` counts. Not compared
       when a PPDU ended otherwise than listed, was aborted, or has no
       model count, and the log says which
   * - ``CNT_TRACK_HOLD``, under ``+TRACK_HOLD_SEEN``
     - above 0
   * - Abort beats, when the summary gives ``abort_beats``
     - exactly that many, times ``repeat``
   * - Overlap, when the summary sets ``overlap``
     - the first STF sample of every PPDU but the first (``T0 - 5N/4``) is
       accepted in an earlier cycle than the TLAST of the PPDU before it
   * - Abort timing, under ``+ABORT_PPDU=i``
     - PPDU ``i`` made no header request, and its report arrived when the
       front end had played between ``+ABORT_FROM`` and ``+ABORT_TO``
       samples past its ``T0``

The traffic flow ends when the front end has played the file, every report
has arrived and the soft-bit stream has been idle for 64 cycles, or 150,000
cycles after the last sample, whichever comes first.

These concurrent assertions run in every test.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_llr_stable``, ``a_hdr_req_stable``, ``a_rpt_stable``
     - payload stable and valid held while valid is high and ready low
   * - ``a_ready_outside_reset``
     - ``o_s_tready``, ``o_hdr_rsp_ready`` and ``o_pready`` high in every
       cycle outside reset, the first one included
   * - ``a_quiet_in_reset``
     - from the second reset cycle on, the three readies, every output
       valid and ``o_irq`` low
   * - ``a_known_controls``, ``a_known_payload``
     - no X on a valid, ready or ``o_irq`` outside reset, nor on a payload
       while its valid is high

A cycle watchdog (``MAX_CYCLES``, by default the case's cycles times
``repeat`` plus 300,000) ends a run with an error. A run passes when at least
one check ran and none failed, and it prints ``PASS tb_ane_ofdmrx`` with the
check count. The last lines of every run give the simulation speed in cycles
per second of wall time.

Tests
-----

Each test first runs the stimulus generator into ``build/<test>`` and then
the simulator. The generator writes a key into ``stimulus.key``, the SHA-256
of the model's sources and of the case as resolved, and keeps the files of an
earlier run whose key matches. A change to the model or to the case
therefore regenerates the stimulus, and a rerun does not.

Most top-level tests run the design in two states from a random start state
drawn from the test's seed (``SIM_RANDOM_STATE`` in the tools folder, given
the module ``ane_ofdmrx``), which is the start state that the requirements
ask for and simulates about twice as fast. The testbench stays in four
states. The short tests named in ``TOP_FOUR_STATE`` in ``dv/top/test.mk``
run the design in four states from unknown values instead, because only
there can ``a_known_controls`` and ``a_known_payload`` catch an unknown value
that reaches a port. The verification page lists them.

.. list-table::
   :header-rows: 1

   * - Make target
     - Case, seed
     - What it adds
   * - ``test-top_bpsk_80``
     - ``one_stream.bpsk_80``, 1
     - two BPSK PPDUs at 80 MHz, CP 1/4, 16 us apart
   * - ``test-top_mixed_80``
     - ``one_stream.mixed_80``, 1
     - BPSK, QPSK, 16-QAM and 64-QAM back to back, CP 1/4 and 1/16
   * - ``test-top_mixed_160``
     - ``one_stream.mixed_160``, 1
     - the same at 160 MHz
   * - ``test-top_mixed_320``
     - ``one_stream.mixed_320``, 1
     - the same at 320 MHz, 2 or 3 data symbols each
   * - ``test-top_backpressure``
     - ``one_stream.qam64_cp16_80``, 2
     - LLR ready 60 % with 3000-cycle stalls, header port ready 40 % and
       answers after 1000 cycles, report reader ready 20 %
   * - ``test-top_reset``
     - ``one_stream.bpsk_80``, 3
     - reset for 16 cycles at sample 6000 (DATA of the first PPDU), then a
       sample and an APB read in the first cycle after reset and the whole
       case again
   * - ``test-top_bad_crc``
     - ``corner.bad_crc``, 4
     - a PPDU with a bad header CRC, then a good one
   * - ``test-top_registers``
     - none, 5
     - reset values, read-write fields (``TRACK`` among them), byte strobes,
       writes to read-only registers, commit while idle, ARMED, W1C, counter
       clear up to ``CNT_TRACK_HOLD``, PSLVERR and read zero on unmapped
       addresses, reset after writes with a read in the first cycle after it
   * - ``test-top_mimo_4x4``
     - ``mimo.qam4096_80_short``, 6
     - one 4-stream 4096-QAM PPDU with 3 data symbols at 40 dB SNR on a
       16-tap Rayleigh channel, CP 1/16, so the tap EVM bound is the
       accuracy target's 0.5 dB
   * - ``test-top_mimo_2x2``
     - ``mimo.qam16_2x2_80``, 7
     - two 2-stream 16-QAM PPDUs at 35 dB SNR, 16 taps, CP 1/16
   * - ``test-top_hdr_timeout``
     - ``flow.hdr_timeout``, 8
     - four BPSK PPDUs: the first answered after the timeout while the
       second's request is outstanding, the third never answered; reasons
       3, 0, 3, 0, two timeouts and one stale answer counted
   * - ``test-top_truncated``
     - ``corner.truncated``, 9
     - a QPSK PPDU cut after 2 of its 6 data symbols (reason 5, an abort
       beat if beats had left), then a whole one
   * - ``test-top_rpt_overflow``
     - ``flow.rpt_overflow``, 10
     - six BPSK PPDUs 4 us apart with the report reader held: every PPDU
       received, reports of PPDUs 0 to 3 delivered, two dropped and counted
   * - ``test-top_commit``
     - ``flow.commit_80_160``, 11
     - a QPSK PPDU at 80 MHz, then one at 160 MHz, with the commit written
       in the middle of the first PPDU
   * - ``test-top_cfo_wrap``
     - ``corner.cfo_sweep``, 12
     - six QPSK PPDUs at +-1.24, +-1.25 and +-1.26 MHz, every one received
   * - ``test-top_three_ppdu``
     - ``flow.three_ppdu_80``, 13
     - three one-symbol BPSK PPDUs 8 us apart (2, 1 and 1 streams) with
       the decoder stalled for 150 us from the end of PPDU 0; PPDU 0 must be
       received, PPDUs 1 and 2 received or aborted as overflows
   * - ``test-top_stall_80``
     - ``flow.stall_80``, 14
     - a 64-QAM PPDU of 6 symbols, then a QPSK PPDU 16 us later, with the
       decoder stalled for 48 us from 16 us before the end of the first; the
       second is received or aborted as an overflow

After reset, and again after the reset of ``test-top_reset``, the traffic
flow reads ``ID`` in the first cycle, writes ``CARRIER`` from the summary,
commits and waits for ``COMMIT`` to clear, then writes ``LLR_SHIFT``,
``IRQ_ENABLE`` (``PPDU_DONE``, or ``irq_enable`` of the summary), ``TRACK``
of the first PPDU when the case has ``track.txt``, and ``CTRL``
(``ENABLE``, ``DBG_EN`` and ``SMOOTH_OFF`` from the summary). The
thresholds keep their reset values, and so does ``TRACK`` in a case without
``track.txt``.

When the summary names a second carrier (``bw_next``), a second thread
writes ``CARRIER`` and ``COMMIT`` once the front end has played
``commit_at`` samples, which lies in the middle of the first carrier's last
PPDU. It then expects ``COMMIT`` to read 1, ``STATUS`` to show BUSY and
COMMIT_PENDING without ARMED, and ``CARRIER_LIVE`` to keep the old value. It
polls ``COMMIT`` every 32 cycles. While the commit is pending, either a PPDU
of the first carrier must still be open or the soft-bit stream busy. Once
it reads 0, every PPDU of the first carrier must have been closed by TLAST,
``CARRIER_LIVE`` must hold the new value, and this must happen before the
front end reaches the second carrier's first ``T0``.

Running a case
--------------

Any case of ``python3 -m dv.model.stimulus --list`` runs by hand like this:

.. code-block:: none

   python3 -m dv.model.stimulus --case corner.truncated --out build/trunc
   <simulator> -f dv/top/files.f --top tb_ane_ofdmrx --seed 7 \
       +CASE_DIR=build/trunc +RUN_DIR=build/trunc +LLR_READY_PCT=80

where the simulator is called as ``SIM_RUN`` in the tools folder does. The
plusargs are ``CASE_DIR``, ``RUN_DIR`` (for the wall-clock file), ``TEST``
(``traffic`` or ``registers``), ``RESET_AT`` (sample count),
``RESET_CYCLES`` (16, the length of that reset), ``RESET_IRQ_PENDING`` (the
reset must find ``o_irq`` high, a report seen and samples still to play),
``MAX_CYCLES``, ``HDR_LATENCY`` (300), ``HDR_READY_PCT``, ``HDR_TIMEOUT``
(written to the register when given), ``LLR_READY_PCT``,
``LLR_STALL_PER_MILLE``, ``LLR_STALL_CYCLES`` (2000), ``RPT_READY_PCT``,
``TAP_DETAIL``, ``TAP_DUMP``, ``ABORT_PPDU``, ``ABORT_FROM``, ``ABORT_TO``,
``REFUSED_COMMITS``, ``TRACK_SKIP_PER_PPDU``, ``TRACK_HOLD_SEEN``,
``TRACK_ABORT_PPDU`` and the target monitor's, with 100 % ready by default. Under Verilator, ``$error`` stops the run unless
``+verilator+error+limit+1000`` is given.

Results
-------

The table gives the latest run of every top-level test, seventeen tests run
with ``BUILD=build/v5`` and ``make -j4`` in three batches on a shared 8-core
machine, after the model took the estimation rules of the specification and
the sign rule above. Other simulations shared the machine, so the wall times
are long. Earlier runs on a busier machine ran at 1,500 to 4,500 cycles per
second. The set is 1.75 million cycles, so at 3,000 cycles per second and
job it needs about 5 minutes on two cores.

.. list-table::
   :header-rows: 1

   * - Make target
     - Cycles
     - Wall time (s)
     - Result
   * - ``test-top_bpsk_80``
     - 84,131
     - 23.4
     - pass
   * - ``test-top_mixed_80``
     - 143,027
     - 33.4
     - pass
   * - ``test-top_mixed_160``
     - 143,029
     - 38.3
     - pass
   * - ``test-top_mixed_320``
     - 143,030
     - 31.8
     - pass
   * - ``test-top_backpressure``
     - 132,803
     - 23.4
     - pass
   * - ``test-top_reset``
     - 111,144
     - 24.5
     - pass
   * - ``test-top_bad_crc``
     - 78,371
     - 22.9
     - pass
   * - ``test-top_registers``
     - 556
     - 0.7
     - pass
   * - ``test-top_mimo_4x4``
     - 40,787
     - 15.4
     - pass
   * - ``test-top_mimo_2x2``
     - 75,779
     - 19.4
     - pass
   * - ``test-top_hdr_timeout``
     - 127,907
     - 25.0
     - pass
   * - ``test-top_truncated``
     - 87,011
     - 23.1
     - pass, with an abort beat
   * - ``test-top_rpt_overflow``
     - 163,052
     - 22.0
     - pass, two reports dropped and counted
   * - ``test-top_commit``
     - 84,131
     - 20.0
     - pass
   * - ``test-top_cfo_wrap``
     - 163,043
     - 21.7
     - pass
   * - ``test-top_three_ppdu``
     - 88,739
     - 22.5
     - pass, PPDU 2 aborted as an overflow and reported before PPDUs 0 and 1
   * - ``test-top_stall_80``
     - 84,131
     - 21.0
     - pass, PPDU B received

``dv/known_issues.txt`` lists the failing tests, and none of these
seventeen is among them now. Slang elaborates the testbench with the whole
design without warnings. The model's corner and MIMO cases without a make
target (``corner.dead_antenna``, ``corner.rank_deficient``,
``corner.no_gap``, ``corner.spread_limit_80``, ``corner.cfo_wrap_pos``,
``corner.cfo_wrap_neg``, ``mimo.qam4096_80``, ``mimo.qam4096_80_ppm``,
``mimo.qam4096_320_ppm``, ``mimo.streams_2_3_160`` and
``mimo.throughput_320``) have not been run.
The closure tests below cover the same ground for three streams, weak
channels and PPDUs with no gap. The Verilator runs are in the next section.

Design review tests
~~~~~~~~~~~~~~~~~~~

The cases of ``dv/tests/cases/review.py`` cover the review's findings at the
top level (design review page). The sampling offset follows the model's
sign, so -20 ppm is a fast receive clock and the PPDU takes more samples.
The table gives the latest run, with the reference model that follows the
specification's energy rule for ``T0`` and the design with the same rule,
run with ``make -j3`` beside other jobs on the shared 8-core machine (load
average about 40). The wall time is the simulation's alone, from the speed
line. The EVM limit is the lower of the model's and the ideal-timing
model's EVM plus 0.5 dB where the ideal-timing bound applies (marked with
a star), and the model's EVM plus 0.5 dB elsewhere.

.. list-table::
   :header-rows: 1

   * - Make target
     - Cycles
     - Wall time (s)
     - Result, tap EVM in dB (model, ideal-timing model)
   * - ``test-top_ppm_fast_80``
     - 43,236
     - 30.1
     - pass, -24.84 (-24.90, -24.90 *)
   * - ``test-top_ppm_slow_80``
     - 43,232
     - 33.7
     - pass, -26.99 (-27.03, -27.03 *)
   * - ``test-top_ppm_fast_320``
     - 38,343
     - 26.2
     - pass, -26.26 (-26.24, -26.24 *)
   * - ``test-top_ppm_slow_320``
     - 38,342
     - 26.0
     - pass, -23.68 (-23.65, -23.65 *)
   * - ``test-top_smooth_on_80``
     - 40,788
     - 35.3
     - pass, -26.51 (-26.60, -26.60 *)
   * - ``test-top_smooth_off_80``
     - 40,788
     - 23.7
     - pass, -25.24 (-25.27, -25.27 *)
   * - ``test-top_spread_limit_80``
     - 40,788
     - 21.7
     - pass, -27.25 (-27.29, -27.33 *), ``T0`` 2 samples after the first
       path in both
   * - ``test-top_one_symbol_320``
     - 96,231
     - 36.7
     - pass, -25.82 (-25.83, -25.83)
   * - ``test-top_snr_fast_320``
     - 35,895
     - 12.9
     - pass, SNR within 1 qdB of the model
   * - ``test-top_snr_slow_320``
     - 35,894
     - 12.5
     - pass, SNR within 1 qdB of the model
   * - ``test-top_long_fast_80``
     - 190,116
     - 41.5
     - pass, -33.75 (-33.78, -33.78)
   * - ``test-top_long_slow_80``
     - 190,112
     - 54.7
     - pass, -33.92 (-33.96, -33.96)
   * - ``test-top_stall_recovery_80``
     - 62,820
     - 24.4
     - pass, recovery figures below

Finding S1 made the first runs of these tests fail on ``T0``. On the uniform
19-tap channels at 80 MHz ``T0`` lay 6 to 11 samples after the first path
when a later path was the strongest, and PPDU 1 of
``test-top_one_symbol_320`` landed 326 samples early on a correlator
sidelobe inside the LTF guard, which the second LTF copy confirms like a
true peak. The search now starts 3N/32 samples after the detector's STF run
ends, past that sidelobe, and ``T0`` follows the energy rule of the
specification, so every ``T0`` of these tests equals the model's. On the
channel at the delay-spread limit both put ``T0`` 2 samples after the first
path, which the rule allows there because the first taps of a uniform
19-tap channel each hold only 1/19 of the power. The two one-symbol PPDUs
with four streams at CP 1/16 match the model within 0.05 dB in both half
bands, so their top tones did not use stale weights.

The long PPDUs have 64 data symbols, 448 short of the longest PPDU, so their
drift is 0.7 samples instead of the 6 that the delay-spread limit allows
for. The 512-symbol PPDUs at 2048 points are the fine-timing tests below.

``test-top_stall_recovery_80`` holds the decoder for 45 us from 40 us before
the end of one 12-symbol 4x4 4096-QAM PPDU at 80 MHz. The backlog then
leaves the block as follows.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - First beat after the release
     - same cycle
   * - Beats up to TLAST
     - 3,248 in 3,487 cycles
   * - Idle cycles up to TLAST
     - 239
   * - Back-to-back beats from the release
     - 1,280 cycles
   * - Last idle cycle
     - 3,023 cycles after the release

The stream runs back to back for the first 1,280 cycles. After that every
second 256-cycle block carries only 159 to 207 beats, and the stream does
not return to full rate before the backlog is drained. This agrees with the
known weakness of the symbol buffer's reader, which does not start the next
symbol's pilots while the current data tones finish.

Fine-timing tests
~~~~~~~~~~~~~~~~~

The cases of ``dv/tests/cases/timing.py`` are in ``dv/top/test_timing.mk``.
All run at 320 MHz (2048 points), CP 1/16, and every check of the tables
above applies. Four of them are also held to the ideal-timing model, and
two to the specification's ``T0`` bound on a compact channel, 2 samples
before to 1 sample after the first path.

.. list-table::
   :header-rows: 1

   * - Make target
     - Case, seed
     - Stimulus
   * - ``test-top_two_path_320``
     - ``timing.two_path_320``, 81
     - finding S1: the first path with a third of the power 60 samples
       ahead of the stronger one, both at fixed power with random phases,
       40 dB, one PPDU of four 4096-QAM streams and 3 data symbols.
       Ideal-timing bound and ``T0`` bound
   * - ``test-top_drift_fast_320``
     - ``timing.drift_320_fast``, 82
     - finding R8: one PPDU of 512 data symbols, 20 ppm fast, on a uniform
       74-tap Rayleigh channel (the CP 1/16 delay-spread limit of 73
       samples), 35 dB. Ideal-timing bound
   * - ``test-top_drift_slow_320``
     - ``timing.drift_320_slow``, 83
     - the same 20 ppm slow
   * - ``test-top_accuracy_fast_320``
     - ``timing.qam4096_320_fast``, 84
     - the accuracy target at 2048 points: two PPDUs of four 4096-QAM
       streams and 6 data symbols, 40 dB, 16 taps, 20 ppm fast.
       Ideal-timing bound
   * - ``test-top_accuracy_slow_320``
     - ``timing.qam4096_320_slow``, 85
     - the same 20 ppm slow
   * - ``test-top_sidelobe_320``
     - ``timing.snr_320_slow_302``, 86
     - the PPDU of ``review.snr_320_slow`` drawn with seed 302 (8 taps,
       30 dB, 20 ppm slow, four 64-QAM streams, one data symbol). ``T0``
       bound

The drift PPDUs carry one BPSK stream. The case is about the window and the
drift, and the number of streams and the modulation do not change the
length of a 512-symbol PPDU (1.29 million cycles) but do change the model's
and the testbench's work per symbol. One stream of BPSK ran at 11,600 to
60,000 cycles per second depending on the load, against 2,400 to 10,000
for the four-stream cases. A drift test took 66 s on a quiet machine (with
the model before the energy rule) and 4 minutes beside other jobs, of which
about a minute is the stimulus, mostly the 74-tap channel and the
resampling.

.. list-table::
   :header-rows: 1

   * - Make target
     - Cycles
     - Wall time, whole test (s)
     - ``T0`` (design, model, first path)
     - Result, tap EVM in dB (model, ideal-timing model)
   * - ``test-top_two_path_320``
     - 40,791
     - 42
     - 5120, 5120, 5120
     - pass, -33.55 (-33.59, -33.59)
   * - ``test-top_drift_fast_320``
     - 1,286,848
     - 238
     - 5121, 5121, 5120
     - pass, -32.09 (-32.13, -32.13)
   * - ``test-top_drift_slow_320``
     - 1,286,798
     - 245
     - 5129, 5129, 5120
     - pass, -32.06 (-32.07, -32.05)
   * - ``test-top_accuracy_fast_320``
     - 90,473
     - 68
     - 5120 and 42753 in all three
     - pass, -25.41 (-25.43, -25.43)
   * - ``test-top_accuracy_slow_320``
     - 90,469
     - 70
     - 5120 and 42751 in all three
     - pass, -25.83 (-25.88, -25.88)
   * - ``test-top_sidelobe_320``
     - 35,894
     - 31
     - 5120, 5120, 5120
     - pass, -18.47 (-18.47, -18.47)

The wall times are for ``make test-<test>`` with a fresh build folder,
three tests at a time beside other jobs (load average about 45). Under the
former rule (the earliest sample within N/32 before the peak that reaches
three quarters of it, with a 64-sample reference) the design put ``T0`` of
``test-top_two_path_320`` 60 samples late on the stronger path, with a tap
EVM of -14.30 dB, and ``test-top_sidelobe_320`` 64 samples early. The cause
of the latter was the rule, not the design: the 64-sample reference has a
sidelobe 64 labels before the peak that reached 0.75 and 0.76 of it on that
channel (the first and the second LTF copy), so the design and the sync
unit's golden model both followed the former text. The drift cases then put
``T0`` 161 samples early and 293 samples late, with tap EVMs of -9.8 and
-2.7 dB. With the energy rule all six equal the model. On the uniform
74-tap channel the rule leaves up to about 24 late among 20 random draws in
the model (1 and 9 in these two), since each tap holds only 1/74 of the
power, and the ideal-timing bound is what limits the harm.

Closure tests
~~~~~~~~~~~~~

The cases of ``dv/tests/cases/closure.py`` and the full throughput run are
in ``dv/top/test_closure.mk``. Every PPDU runs on 4x4 i.i.d. Rayleigh taps
with a 1 dB exponential profile, and every check of the tables above applies.
The last column names what each test adds.

.. list-table::
   :header-rows: 1

   * - Make target
     - Case, seed
     - Stimulus and checks
   * - ``test-top_streams_3_80``
     - ``closure.streams_3_80``, 81
     - two 3-stream PPDUs at 80 MHz, 256-QAM and 1024-QAM, 40 dB, 16 taps,
       so the inverter's three-stream case runs end to end
   * - ``test-top_streams_2_320``
     - ``closure.streams_2_320``, 82
     - two 2-stream PPDUs at 320 MHz, 4096-QAM CP 1/16 and 64-QAM CP 1/4,
       40 dB, 16 taps
   * - ``test-top_dead_antenna_80``
     - ``closure.dead_antenna_80``, 83
     - antenna 1 carries noise only, input at -15 dBFS: a 3-stream 16-QAM
       PPDU and a 4-stream QPSK PPDU, whose ``P`` has the noise term as its
       smallest eigenvalue
   * - ``test-top_dead_antenna_low_80``
     - ``closure.dead_antenna_low_80``, 83
     - the same at -30 dBFS, the lowest input level of the specification
   * - ``test-top_rank_deficient_80``
     - ``closure.rank_deficient_80``, 84
     - transmit chains 2 and 3 repeat chains 0 and 1 turned by a quarter
       turn (rank 2), input at -15 dBFS: 4, 3 and 2 streams
   * - ``test-top_rank_deficient_high_80``
     - ``closure.rank_deficient_high_80``, 84
     - the same at -6 dBFS, the highest input level of the specification
   * - ``test-top_overlap_80``
     - ``closure.overlap_80``, 85
     - three PPDUs with no gap (4, 2 and 4 streams), so each STF arrives
       while the previous PPDU's last symbols are in the detector. The
       testbench records the cycle of each STF's first sample and of each
       TLAST and fails unless the STF came first (``overlap``)
   * - ``test-top_overflow_80``
     - ``closure.overflow_80``, 86
     - a 2-stream 64-QAM PPDU of 60 symbols whose decoder is held for
       150 us from data symbol 10, then a 16-QAM PPDU. The first must end
       with an overflow (reason 4) and one abort beat, its soft bits before
       the abort are compared with the model, ``CNT_OVERFLOW`` reads 1,
       ``IRQ_STATUS`` has ``ABORT`` and ``OVERFLOW`` and ``o_irq`` rises with
       only ``OVERFLOW`` enabled. The second must be received
   * - ``test-top_commit_320_80``
     - ``closure.commit_320_80``, 87
     - a 2-stream PPDU at 320 MHz, then one at 80 MHz, with the commit from
       2048 to 512 points written in the middle of the first PPDU
   * - ``test-top_commit_80_320``
     - ``closure.commit_80_320``, 88
     - the same from 80 to 320 MHz
   * - ``test-top_throughput``
     - ``targets.throughput``, 26
     - the sustained-throughput target: one PPDU of 200 symbols, 4x4
       4096-QAM at 320 MHz, played 50 times with 16 us gaps, decoder always
       ready, under ``+TARGETS +TARGETS_TIMING_REPORT``. No sample may be
       dropped, and every soft bit of every PPDU must be delivered. It is
       not in ``TOP_TESTS``, so ``make test`` and CI leave it out, and it
       runs on its own as ``make test-top_throughput``

The table gives the run of ``make test BUILD=build/vclosure JOBS=2`` on a
copy of the committed design and model, on the shared 8-core machine. Cycles
and wall time come from each run's speed line.

.. list-table::
   :header-rows: 1

   * - Make target
     - Cycles
     - Wall time (s)
     - Result
   * - ``test-top_streams_3_80``
     - 73,620
     - 24.5
     - pass, EVM -34.65 dB (model -34.68 dB)
   * - ``test-top_streams_2_320``
     - 71,751
     - 20.6
     - pass, EVM -40.03 dB (model -40.06 dB)
   * - ``test-top_dead_antenna_80``
     - 73,620
     - 18.9
     - pass, EVM -11.42 dB (model -11.41 dB)
   * - ``test-top_dead_antenna_low_80``
     - 73,620
     - 14.7
     - pass, EVM -11.30 dB (model -11.40 dB)
   * - ``test-top_rank_deficient_80``
     - 103,716
     - 24.5
     - pass, EVM -11.43 dB (model -11.42 dB)
   * - ``test-top_rank_deficient_high_80``
     - 103,716
     - 19.6
     - pass, 16 sure soft bits of the wrong sign (bound 31), EVM 0.93 dB
       (model 0.92 dB)
   * - ``test-top_overlap_80``
     - 89,460
     - 15.8
     - pass, each STF entered 1,228 and 1,224 cycles before the previous
       TLAST
   * - ``test-top_overflow_80``
     - 216,624
     - 34.4
     - pass, ``o_irq`` rose 25,675 cycles (71 us) after the stall began,
       one abort beat, the next PPDU received
   * - ``test-top_commit_320_80``
     - 85,143
     - 19.4
     - pass, commit taken 17,418 cycles after it was written
   * - ``test-top_commit_80_320``
     - 85,284
     - 16.2
     - pass, commit taken 14,630 cycles after it was written
   * - ``test-top_throughput``
     - 25,863,837
     - 995.6
     - pass, 22,988,800 samples accepted and none dropped, every beat of
       the 10,000 data symbols delivered, no sure soft bit of the wrong
       sign, EVM -24.38 dB (model -24.42 dB)

The whole ``make test`` took 33 minutes with ``JOBS=2`` (71 tests, every
one passed), of which the throughput run took about 20 minutes: about 3 for
its stimulus and 16.6 for the simulation. A rerun keeps the 70 MB of
stimulus, whose key check takes 2 s. The throughput run has since left
``make test``, because it alone took about a quarter of CI's processor time.
``test-top_throughput_short`` checks the same flow over five PPDUs in CI.

Three of these tests failed on their first runs, and the design or the
model was changed after each failure. ``test-top_streams_2_320`` found
PPDU 1 114 samples late, on the fine-timing rule before the present one.
``test-top_dead_antenna_low_80`` lost its first PPDU after two false
alarms, which also happened with every antenna live at -30 dBFS: a detection
in the nearly silent gap took the fine-timing window, and the packet
detector now qualifies only above a power floor. On the rank-2 channel at
-6 dBFS the common phase of the PPDUs with more streams than the rank lay
90 to 160 degrees from the model's, because the large pilots of the
unresolvable streams led the fit. The tracker now weights each stream's
pilots by its SINR, and the model follows the same steps. The saturation
check, the overlap check and the overflow checks have not failed on the
design so far.

Cover tests
~~~~~~~~~~~

The cases of ``dv/tests/cases/cover.py`` are in ``dv/top/test_cover.mk``.
They reach cover bins that the tests above leave empty (see the coverage
section of the verification page), with 8 Rayleigh taps, 2 or 3 data
symbols a PPDU and every check of the tables above.

.. list-table::
   :header-rows: 1

   * - Make target
     - Case, seed
     - Stimulus and checks
   * - ``test-top_header_range_80``
     - ``cover.header_range_80``, 91
     - five 2-stream PPDUs at 80 MHz. The headers of PPDUs 1 to 3 pass
       their CRC but carry modulation 7, 600 symbols and 0 symbols. Each of
       these must end with reason 2 and no beat, ``CNT_HDR_RANGE`` must read
       3, and PPDUs 0 and 4 must be received
   * - ``test-top_header_streams_80``
     - ``cover.header_streams_80``, 92
     - antennas 0 to 2 active (``ant_mask`` 7): a 2-stream PPDU, one whose
       header asks for four streams (reason 2), then a 3-stream PPDU
   * - ``test-top_streams_2_3_160``
     - ``cover.streams_2_3_160``, 93
     - a 2-stream 256-QAM PPDU and a 3-stream 64-QAM PPDU at 160 MHz
   * - ``test-top_streams_3_320``
     - ``cover.streams_3_320``, 94
     - one 3-stream 256-QAM PPDU at 320 MHz
   * - ``test-top_bank_overlap_80``
     - ``cover.bank_overlap_80``, 95
     - three PPDUs with no gap (2, 4 and 2 streams) under
       ``+LLR_READY_PCT=5``. The slow decoder backs up the pipeline, so PPDU
       2's header request (bank 0) leaves while PPDU 1 (bank 1) still
       delivers soft bits. The overlap check applies

The table gives the run of ``make test-<name> BUILD=build/vcover JOBS=1``
on a copy of the committed design with these cases and testbench checks
added. Cycles and wall time come from each run's speed line.

.. list-table::
   :header-rows: 1

   * - Make target
     - Cycles
     - Wall time (s)
     - Result
   * - ``test-top_header_range_80``
     - 168,518
     - 15.1
     - pass, reports of PPDUs 1 to 3 with reason 2 and flags 05
   * - ``test-top_header_streams_80``
     - 103,718
     - 15.6
     - pass, PPDU 1 with reason 2
   * - ``test-top_streams_2_3_160``
     - 71,176
     - 12.9
     - pass
   * - ``test-top_streams_3_320``
     - 38,345
     - 7.8
     - pass
   * - ``test-top_bank_overlap_80``
     - 89,462
     - 10.4
     - pass, PPDU 1's TLAST left 13,625 cycles after PPDU 2's STF entered
       and about 2,450 cycles after PPDU 2's header request

Each test was also run once under Verilator with ``make cov-test-<name>``.
Merged with the data of the full coverage run, every required cover bin of
``dv/coverage/cover_bins.txt`` is hit (69 of 69). The five tests alone hit
``cg_end.cp_reason.header_range`` (4 times), the 160 MHz crosses with 2
and 3 streams, the 320 MHz cross with 3 streams, and
``cg_bank.x_bank.bank_0_x_other_busy`` (once). The last one depends on
timing, because PPDU 2's header symbol waits behind PPDU 1's data symbols.
At 10 % decoder readiness PPDU 1's TLAST left before the request, and the
bin was missed.

Two-lane tests
~~~~~~~~~~~~~~

The cases of ``dv/tests/cases/two_lane.py`` are in ``dv/top/test_two_lane.mk``.
They all play the same PPDU of 24 data symbols, 4x4 4096-QAM at 320 MHz
and CP 1/16, at 40 dB on 8 Rayleigh taps (case seed 101). At this rate every
tone is one soft-bit beat, so the framer's FIFOs give the least cover and
the reader gains the least per symbol after a stall. Every check of the
tables above applies, and the target monitor runs with
``+SYMBOL_SURE_PER_MILLE=5``. A stall starts 4.2 us after the last sample
of its data symbol, which is about where the reader starts that symbol's
data tones by the architecture's estimate.

.. list-table::
   :header-rows: 1

   * - Make target
     - Case, seed
     - Decoder and checks
   * - ``test-top_two_lane_ready_320``
     - ``two_lane.ready_320``, 101
     - always ready. Weight time and latency are checked, and no sample
       may be dropped
   * - ``test-top_two_lane_stall_2us_320``
     - ``two_lane.stall_2us_320``, 102
     - held for 2 us from data symbol 1. The PPDU must be received, and
       the latency is printed (``+TARGETS_LATENCY_REPORT``)
   * - ``test-top_two_lane_stall_5us_320``
     - ``two_lane.stall_5us_320``, 103
     - the same for 4.7 us, the stall of finding R12 (design review page)
   * - ``test-top_two_lane_stall_10us_320``
     - ``two_lane.stall_10us_320``, 104
     - held for 10 us from data symbol 12. An overflow is allowed
   * - ``test-top_two_lane_overflow_320``
     - ``two_lane.overflow_320``, 105
     - held for 30 us from data symbol 12. The PPDU must end with an
       overflow (reason 4) and one abort beat, and its soft bits before the
       abort are compared with the model

Catch-up tests
~~~~~~~~~~~~~~

The cases of ``dv/tests/cases/catchup.py`` are in ``dv/top/test_catchup.mk``.
They make the feeder fall behind the input and then catch up, at 35 dB on
4 Rayleigh taps. No PPDU may end in an overflow. The hold and stall tests
run the target monitor with ``+TARGETS_TIMING_REPORT`` and then read
``targets.txt`` to show that the feeder was really held, so a design that
never falls behind fails them too.

.. list-table::
   :header-rows: 1

   * - Make target
     - Case, seed
     - Stimulus and checks
   * - ``test-top_sync_buffered_320``
     - ``catchup.sync_320``, 101
     - two PPDUs at 320 MHz, CFO +150 and -420 kHz, 2 streams of 64-QAM at
       CP 1/16 and 1 stream of 16-QAM at CP 1/4. LTF1 is complete in the
       buffer at the sync decision, so LTF1 and LTF2 go in at one pair per
       cycle while samples arrive on 8 cycles of 9
   * - ``test-top_hdr_hold_80``
     - ``catchup.hdr_hold_80``, 102
     - two PPDUs at CP 1/4 (2 streams of 64-QAM and 6 symbols, 1 stream
       and 4 symbols), header answer 18,500 cycles after the request and
       ``HDR_TIMEOUT`` 400 cycles above it, so MLTF4 waits in the buffer.
       Fails unless the weight time of every PPDU is above one symbol
       period
   * - ``test-top_hdr_hold_160``
     - ``catchup.hdr_hold_160``, 103
     - the same at 160 MHz, answer after 12,200 cycles
   * - ``test-top_hdr_hold_320``
     - ``catchup.hdr_hold_320``, 104
     - the same at 320 MHz, answer after 9,100 cycles
   * - ``test-top_catchup_stall_80``
     - ``catchup.stall_80``, 105
     - one PPDU of 2 streams of 256-QAM at CP 1/4 and 14 symbols, decoder
       held for 40 us from data symbol 2. Fails unless some symbol's
       latency is above 2P, which shows that the feeder waited for a bank
       credit
   * - ``test-top_catchup_stall_160``
     - ``catchup.stall_160``, 106
     - the same at 160 MHz, 12 symbols, held for 26 us
   * - ``test-top_catchup_stall_320``
     - ``catchup.stall_320``, 107
     - the same at 320 MHz, 10 symbols, held for 11 us

The hold and stall lengths were set from the measured timing, so a change
of latency can make a case miss what it aims at. The tests then fail rather
than pass quietly. The sync test cannot see whether LTF1 really went in at
one pair per cycle, only that both PPDUs are received.

The table gives the tests of one ``make test`` of the integrated design on
the shared 8-core machine. Cycles and wall time come from each run's speed
line. The weight time and latency of these runs are on the verification
page.

.. list-table::
   :header-rows: 1

   * - Make target
     - Cycles
     - Wall time (s)
     - Result, tap EVM in dB (model)
   * - ``test-top_two_lane_ready_320``
     - 92,201
     - 37.1
     - pass, -28.14 (-28.17), no sure soft bit of the wrong sign
   * - ``test-top_two_lane_stall_2us_320``
     - 92,201
     - 30.8
     - pass, -28.14 (-28.17), received
   * - ``test-top_two_lane_stall_5us_320``
     - 92,201
     - 34.0
     - pass, -28.14 (-28.17), received
   * - ``test-top_two_lane_stall_10us_320``
     - 92,201
     - 32.3
     - pass, -28.14 (-28.17), received
   * - ``test-top_two_lane_overflow_320``
     - 92,197
     - 20.0
     - pass, overflow (reason 4) and one abort beat, no sure soft bit of
       the wrong sign before it
   * - ``test-top_sync_buffered_320``
     - 68,441
     - 36.5
     - pass, -37.41 (-37.42)
   * - ``test-top_hdr_hold_80``
     - 89,894
     - 54.0
     - pass, -36.51 (-36.53)
   * - ``test-top_hdr_hold_160``
     - 89,896
     - 52.8
     - pass, -35.37 (-35.37)
   * - ``test-top_hdr_hold_320``
     - 89,897
     - 54.7
     - pass, -35.54 (-35.55)
   * - ``test-top_catchup_stall_80``
     - 73,766
     - 44.4
     - pass, -34.54 (-34.54)
   * - ``test-top_catchup_stall_160``
     - 68,008
     - 43.9
     - pass, -34.06 (-34.06)
   * - ``test-top_catchup_stall_320``
     - 62,249
     - 43.2
     - pass, -33.85 (-33.86)

The stimulus of a two-lane case takes about 11 s to generate. On the design
before the two-lane change every two-lane test failed.

Release tests
~~~~~~~~~~~~~

The cases of ``dv/tests/cases/release.py`` are in ``dv/top/test_release.mk``.
A case can cut a PPDU short with ``cut_at``, the samples that it keeps from
its ``T0``, and give ``gap_us`` one value per PPDU, so that the next PPDU
can start while the cut one would still have been on the air.

.. list-table::
   :header-rows: 1

   * - Make target
     - Case, seed
     - Stimulus and checks
   * - ``test-top_abort_ltf2_320``
     - ``release.abort_ltf2_320``, 111
     - PPDU A (one QPSK stream) stops 5197 samples after its ``T0``, inside
       its HDR, with ``T0`` 70 samples past the ingress's grid of N/8
       sub-blocks, so the last window before MLTF1 that the loss check judges
       (about 7100 samples after ``T0``, with fewer than N/4 MLTF samples) is
       below the limit, and A is aborted for the signal loss while the
       estimator's noise pass after LTF2 runs. Its report must arrive 7055 to 7979
       samples after ``T0``, the 1039 cycles of the noise pass before the
       header-pass flag, which rose 4369 cycles after A's last LTF2 sample
       in a run of the same case without the cut. A must make no header
       request.
       PPDU B (two 16-QAM streams) starts its STF 8448 samples after A's
       ``T0``, about 4 us after the abort, and must be received with the
       model's SNR
   * - ``test-top_commit_refused_80``
     - ``release.refused_commit_80``, 112
     - two PPDUs 24 us apart at 80 MHz with ``PPDU_DONE`` and
       ``COMMIT_REFUSED`` enabled, under ``+REFUSED_COMMITS`` (below)
   * - ``study-top_tracker``
     - ``release.tracker_80``, 113
     - six PPDUs of six data symbols at the accuracy target's conditions
       (4x4 4096-QAM, CP 1/16, 16 Rayleigh taps, 40 dB), with every check
       of the traffic flow and ``+TAP_DUMP``, then the tracker's share
       (below). Not part of ``make test``

Under ``+REFUSED_COMMITS`` a second thread makes two commits that the
interface page says the block must refuse. The first writes ``BW`` = 3 to
``CARRIER`` while the block is idle, before the first PPDU. The second, in
the middle of PPDU 0, commits the live value and then, while the commit is
pending, writes ``ANT_MASK`` = 0 over it, so that the refused value is the
one copied. After each, once ``COMMIT`` reads 0, ``STATUS.COMMIT_REFUSED``
must read 1 and stay set through a write to ``STATUS``, ``CARRIER_LIVE``
must keep the value of the case, ``CARRIER`` must read back the refused
value, ``IRQ_STATUS.COMMIT_REFUSED`` and ``o_irq`` must be set and clear
after a write of 1, and ``ARMED`` must be back 20 cycles later. PPDU 1 then
shows that the old settings are live, and every check of the traffic flow
applies. At the end, a commit of two antennas is copied and must clear
``STATUS.COMMIT_REFUSED`` without setting the interrupt bit.

``study-top_tracker`` measures the pilot tracker's share of the EVM on the
design. ``dv/top/tracker_share.py`` takes each DATA symbol of the tap dump,
fits a common phase and a slope over its tones and streams to the ideal
points (the data-aided fit of ``make study-tracker``), removes them and
sums the error again. The share is the EVM as tracked less the EVM after
the fit, for the design and, from ``eq.txt``, for the model. The fit also
takes out two degrees of freedom of noise per symbol, about 0.005 dB at
1856 stream tones a symbol. In the run below the design's EVM is -26.47 dB
as tracked and -26.50 dB after the fit, and the model's -26.50 and -26.52
dB, so the design's tracked output lies 0.050 dB above the fitted model.

The known-issues page has the next PPDU's LTF1 reaching the estimator
during an aborted PPDU's noise pass. The arming rule keeps the detector
off until A is aborted, so B can only start after the abort, and B's LTF1
leaves the feeder only after B's fine-timing verdict, about N + W + 256
samples after B's ``T0``. That puts at least B's STF, LTF1 and half of its
LTF2 (about 4900 samples at 2048 points) between the abort and B's LTF1,
and in this case B's verdict comes about 5400 samples after A's header-pass
flag. The case therefore shows the abort inside the noise pass with the next
PPDU right behind it, but not the overlap itself.

The table gives the run of each target with ``JOBS=2`` on the committed
design with the release tests added. Cycles and wall time come from the
speed line.

.. list-table::
   :header-rows: 1

   * - Make target
     - Cycles
     - Wall time (s)
     - Result
   * - ``test-top_abort_ltf2_320``
     - 50,729
     - 27.5
     - pass, A's report (reason 5) 7440 samples after its ``T0`` and no
       header request, B received with SNR 161 and 161 qdB (model 161 and
       161)
   * - ``test-top_commit_refused_80``
     - 77,834
     - 19.9
     - pass, the idle commit refused 6 cycles after it was written, the
       one in flight when PPDU 0 had ended, PPDU 1 received. The design
       before the refusal failed it (``CARRIER_LIVE`` read 0xF3)
   * - ``study-top_tracker``
     - 259,814
     - 38.9
     - pass, tracker share 0.029 dB on the design and 0.028 dB in the model

Robustness tests
~~~~~~~~~~~~~~~~

The cases of ``dv/tests/cases/robust.py`` are in ``dv/top/test_robust.mk``,
and the verification page lists what each must show. Their checks come
from case keys, and every check of the traffic flow applies.

* ``lone_stfs``. The stimulus adds each STF to the samples after the front
  end and before the model, rounded and clipped like them. The run must end
  with ``CNT_FALSE_ALARM`` equal to the number of lone STFs, one header
  request per PPDU and ``IRQ_STATUS.FALSE_ALARM`` set.
* ``kept_symbols_<i>`` (from ``cut_symbol``). No beat of PPDU ``i`` may
  carry that data symbol or a later one, and its abort beat must follow the
  last beat of the symbol before. In these two cases ``IRQ_STATUS.ABORT``
  must be set exactly when some PPDU is expected to end otherwise than
  received.
* ``enable_off_<i>``, ``enable_on_<i>``, ``hdr_timeout_<i>``. A second
  thread writes ``CTRL`` and ``HDR_TIMEOUT`` at these samples, in case
  order. After the last request beat of a PPDU that gets no answer it reads
  ``STATUS`` back to back until ``ARMED`` is set, starting at once for the
  first such PPDU of a timeout and a cycle later for the second, so that
  the earlier of the two gives the first cycle in which ``ARMED`` reads 1.
  For every unanswered PPDU, the report's cycle and that cycle less
  ``HDR_TIMEOUT`` must be the same at every timeout. The access cycle of a
  read is the one counted, since the interface page times ``STATUS`` by
  nothing finer.
* ``MAY_MISS`` in ``alt_reason``. A PPDU that made no header request by
  the end of the samples counts as missed. It must have no report, and the
  report count and ``CNT_RPT_DROP`` leave it out.

One assertion of the testbench holds in every test: in the first cycle
after a reset of any length the three readies and ``o_irq`` are low, and no
output transfer is accepted. The front end then presents its first sample
in that cycle, which must be taken in the next one, and the APB access that
``configure`` sets up in it must have no wait state.

Channel corner tests
~~~~~~~~~~~~~~~~~~~~

The cases of ``dv/tests/cases/corner_channel.py`` are in
``dv/top/test_channel_corner.mk``. Each PPDU gets a shaped channel
(``channel``), and the level is set on the preamble of every antenna
(``preamble_dbfs``), with the noise in LSB (``noise_lsb``) or as an SNR
(verification page). Every check of the traffic flow applies.

.. list-table::
   :header-rows: 1

   * - Make target
     - Case, seed
     - Stimulus and checks
   * - ``test-top_null_pilot_80``
     - ``corner_channel.null_pilot_80``, 171
     - one 16-QAM stream, CP 1/8, 4 data symbols, preamble at -22 dBFS,
       0.5 LSB rms of noise per antenna, no CFO, through two equal taps one
       sample apart whose null falls exactly on pilot 107 on every antenna.
       The PPDU must be received with the header right
   * - ``test-top_null_pilot_hdr_80``
     - ``corner_channel.null_pilot_hdr_80``, 178
     - the same on a draw (case seed 1526) whose smoothed header estimate
       of tone 107 lies within 0.45 LSB of zero on all four antennas
       (``hdr_zero_tone``), so the design rounds it to zero everywhere and
       the header pass meets an all-zero ``P`` on a pilot. The PPDU must be
       received with the header right
   * - ``test-top_null_pilot_mimo_80``
     - ``corner_channel.null_pilot_mimo_80``, 172
     - two 16-QAM streams, CP 1/16, 17 data symbols with M = 16 and the
       update on (``MU`` 4), with the null on pilot -17 of every antenna
       pair, so the header, MIMO, midamble and refresh passes each meet a
       zero estimate on a pilot
   * - ``test-top_correlated_2ss_80``
     - ``corner_channel.correlated_2ss_80``, 173
     - two QPSK streams, CP 1/16, 3 data symbols, preamble at -14 dBFS per
       antenna, 38 dB SNR, on a flat channel whose column 1 is column 0 plus
       0.25 times a Rayleigh column of its own. MLTF2 and MLTF4 arrive
       11.7 dB below the preamble and the MMSE SINR of the streams is 28 and
       29 dB. At ``LOSS_SHIFT`` 3 the PPDU must be received
   * - ``test-top_correlated_mid_2ss_80``
     - ``corner_channel.correlated_mid_2ss_80``, 174
     - the same with 17 data symbols and M = 16, so the two MID symbols
       cancel too
   * - ``test-top_correlated_mid_4ss_80``
     - ``corner_channel.correlated_mid_4ss_80``, 175
     - four QPSK streams on the same kind of channel with 17 data symbols and
       M = 16, the preamble at -20 dBFS, because MLTF1 arrives about 12 dB
       above it
   * - ``test-top_track_mu0_80``, ``test-top_track_mu1_80``
     - ``corner_channel.track_mu0_80`` and ``track_mu0_off_80``,
       ``track_mu1_80`` and ``track_mu1_off_80``, 176 and 177
     - ``TRACK`` written 0x01 and 0x11 and read back with ``MU`` 2, then
       four streams of 4096-QAM, CP 1/16, 6 data symbols, through a random
       unitary flat channel, preamble at -22 dBFS, 0.5 LSB rms of noise. The
       model runs the update at ``MU`` 2, and no sure soft bit may be of the
       wrong sign (``sure_mismatch_fraction`` 0). Each case is run again with
       the update off on the same samples, and ``track_compare.py near_off``
       lets the design's tap EVM with the update lose at most 0.5 dB more
       against the update off than the model's does

Both runs of the update tests get ``+TAP_EVM_PRINTED_ONLY``, which prints
the tap EVM against the model's bound instead of checking it, because on
these clean channels (model EVM about -52 to -53 dB) the design's own
arithmetic puts its tap EVM about 1 dB above the model's with the update
off as well. The model's EVM at ``MU`` 2 lies 0.9 dB above its EVM with
the update off on the same samples (-51.97 against -52.88 dB and -52.08
against -52.94 dB).

Dense channel tests
~~~~~~~~~~~~~~~~~~~

The cases of ``dv/tests/cases/dense_channel.py`` are in
``dv/top/test_dense.mk``, and the verification page lists what each must
show. Each PPDU is one BPSK symbol from chain 0, with the preamble at
-22 dBFS on every antenna, no CFO and N samples of noise before the next
one. It goes through a new ``uniform`` channel: complex Gaussian taps of
equal mean power, independent for every antenna pair, at every delay from 0
to the delay-spread limit of its CP, with unit mean power per antenna from
chain 0. Each PPDU has its own SNR (``snr_db`` as a list). Every check of
the traffic flow applies, with the report's ``T0`` and CFO tolerances of
``t0_spread`` and the SNR report printed (``+SNR_PRINTED_ONLY``).

.. list-table::
   :header-rows: 1

   * - Make target
     - Case, seed
     - Stimulus and checks
   * - ``test-top_dense_80``
     - ``dense_channel.cp4_80``, 191
     - 24 PPDUs at 80 MHz and CP 1/4 on 114 taps (delays 0 to 113), 12 at
       10 dB, 6 at 20 dB and 6 at 30 dB. Every PPDU must be received
   * - ``test-top_dense_320``
     - ``dense_channel.cp4_cp8_320``, 192
     - 16 PPDUs at 320 MHz, CP 1/4 on 454 taps and CP 1/8 on 201 taps in
       turn, each CP at 20 and 30 dB. Every PPDU must be received
   * - ``test-top_dense_lone_80``
     - ``dense_channel.lone_cp4_80``, 193
     - 16 PPDUs at 80 MHz and CP 1/4 on 114 taps, at 20 and 30 dB in turn,
       40 us apart, each behind a lone STF drawn as in
       ``robust.lone_stf_160`` (-28 to -16 dBFS, 2N to 3N samples of noise
       before the PPDU's STF). The run must end with ``CNT_FALSE_ALARM``
       16, one header request per PPDU and every PPDU received

On these channels the peak of the timing metric lies on one of many paths
of about the same size, and the window energy of the ``T0`` rule is nearly
flat. The model turns its timing reference exactly, and the design through
a step of 2^-14 turn a sample and an 8-bit phase table (sync unit page). A
turn of a quarter of that step put the model's own peak, ``T0`` and CFO
where the design put them on PPDU 6 of ``test-top_dense_80`` (``T0`` 92
samples after the first path in place of 53, the CFO 270,952 NCO steps in
place of -20,116, and the design 267,520). The cases therefore pair the
model's ``T0`` with a PPDU up to the longest delay after its first path,
and allow the design's ``T0`` that far from the model's and its CFO a
quarter of a tone, because the two measure the fine CFO on the labels of
different paths. The SNR follows the ``T0``: the model's SNR of PPDU 18 (30 dB) is
16.5 dB with ``T0`` 100 samples after the first path and 35.8 dB with
``T0`` on it, so it is printed. The soft bits, the tap EVM and the counters are
checked as in every traffic test.

``make study-top_dense`` runs the same kind of PPDU on the design over
every bandwidth, CP and antenna mask (one to four antennas, and four with
one dead), rotating 6, 10, 20 and 30 dB, with 64 PPDUs a case at 80 and 160
MHz and 48 at 320 MHz, and five cases of lone STFs ahead of such PPDUs
(``dv/tests/cases/dense_sweep.py``). It is a report, not a test.
``dv/top/dense_table.py`` counts for each case the PPDUs received (a
reason-0 report within N/2 of the PPDU's ``T0``), lost, and named by an
error, and the lost ones that the model loses too. On the present RTL it
sent 2661 PPDUs and received 2590. The model lost 48 of the 50 lost ones
as well. Of the other two, one went to the design's coarser timing
reference at 6 dB on two antennas (a model with that reference loses it
too), and one sat behind a lone STF on one antenna that design and model
both confirmed, where the model searches again at once and the design only
after the header's abort. No PPDU was lost on four live antennas. Of the
50 lost, 44 were at 6 dB, 3 at 10 dB and 3, at 320 MHz, at 20 and 30 dB
(known issues page). The 21 named by an error were RSSI misses of 5 to 7
qdB on one or two antennas, ``T0`` further than the channel's length from
the model's, and errors after a lost PPDU (known issues page). The run took
39 minutes on two cores.

Long channel tests
~~~~~~~~~~~~~~~~~~

The cases of ``dv/tests/cases/long_channel.py`` are in
``dv/top/test_long.mk``, and the verification page lists what each must
show. They hold the FFT window against the true first path on channels
longer than the CP 1/16 limit, which the fine-timing window of ``W`` labels
cannot span. Each PPDU is one 16-QAM stream of four data symbols from chain
0, with the preamble at -22 dBFS on every antenna, no CFO and N samples of
noise before the next one. It goes through a new draw of its channel,
independent for every antenna pair, with unit mean power per antenna from
chain 0. There are two channels. The first is the accuracy page's three
Rayleigh paths, with 0.3, 1 and 0.3 of the power at 0, 40 and 112 samples
at 80 MHz and at 0, 160 and 448 samples at 320 MHz. The second has equal
Rayleigh taps at every delay up to a delay-spread limit, as in the dense
channel tests. Every check of the traffic flow applies, and the report's
SNR is checked. The report's ``T0`` and CFO are held to the model's within
the tolerances of ``t0_spread``, set to the channel's longest delay as in
the dense channel tests, because on these channels the design's ``T0``
can sit on another path than the model's.

.. list-table::
   :header-rows: 1

   * - Make target
     - Case, seed
     - Stimulus and checks
   * - ``test-top_long_three_80``
     - ``long_channel.three_path_80``, 201
     - 16 PPDUs at 80 MHz and CP 1/4 on the three paths at 35 dB. The tap
       EVM must lie within 1 dB of the ideal-timing model's
       (``ideal_margin_db``)
   * - ``test-top_long_three_320``
     - ``long_channel.three_path_320``, 202
     - the same with 12 PPDUs at 320 MHz
   * - ``test-top_long_equal_80``
     - ``long_channel.equal_80``, 203
     - 16 PPDUs at 80 MHz and CP 1/4 on 114 equal taps (delays 0 to 113,
       the CP 1/4 limit) at 35 dB, bounded in the same way
   * - ``test-top_long_equal_320``
     - ``long_channel.equal_320``, 204
     - the same with 12 PPDUs at 320 MHz on 454 taps
   * - ``test-top_long_cp8_80``
     - ``long_channel.cp8_80``, 205
     - 24 PPDUs at 80 MHz and CP 1/8 on 51 equal taps (the CP 1/8 limit) at
       10 dB. Every PPDU must be received, and the report's ``T0`` must lie
       0 to 2 samples after the true first path (``t0_truth_range``)
   * - ``test-top_long_cp8_320``
     - ``long_channel.cp8_320``, 206
     - 16 PPDUs at 320 MHz and CP 1/8 on 201 equal taps at 10 dB, the
       report's ``T0`` 0 to 8 samples after the true first path

The 35 dB cases are bounded by the ideal-timing model as well as by the
model, because the model would carry a misplaced ``T0`` into its own EVM.
The ideal-timing model's windows start N/64 samples before the true first
path. The margin is 1 dB rather than the 0.5 dB of the accuracy target,
whose conditions these channels are not. The 10 dB cases print the
ideal-timing model's EVM without bounding it.

The ``T0`` range of the 10 dB cases is the window budget of the accuracy
page. A path ``tau`` samples after ``T0`` is clean while ``-N/64 <= tau <=
CP - N/64`` holds at every symbol, and over the longest PPDU the sampling
offset moves ``tau`` by up to the worst drift of the operating limits (6
samples at 80 MHz and 24 at 320 MHz for CP 1/8), so the drift comes off
both ends. For a ``T0`` that lies ``e`` samples after the first path, the
first path (``tau = -e``) is clean while ``e`` is at most N/64 less the
drift. The last path sits at the delay-spread limit, CP less N/64 less the
drift, and is clean while ``e`` is at least 0. This gives 0 to 2 samples
at 80 MHz and 0 to 8 at 320 MHz. The case file computes the drift, the
limit and the range from the numerology, so no ``T0`` before the first path
is allowed on these channels, not even the sample or two that the
specification allows on a compact one.

Midamble tests
~~~~~~~~~~~~~~

The cases of ``dv/tests/cases/midamble.py`` are in ``dv/top/test_midamble.mk``.
A PPDU of a case takes ``mid``, its midamble period in data symbols, and a
case takes ``doppler_hz``, the maximum Doppler frequency of a Rayleigh
channel that changes during the PPDU. Every check of the traffic flow
applies, and in every case with midambles the midamble monitor checks each
report's ``mid_count`` and ``CNT_MIDAMBLE``.

.. list-table::
   :header-rows: 1

   * - Make target
     - Case, seed
     - Stimulus and checks
   * - ``test-top_mid_targets_80``, ``test-top_mid_targets_160``,
       ``test-top_mid_targets_320``
     - ``midamble.timing_80``, ``timing_160``, ``timing_320``, 121 to 123
     - one PPDU per CP (4 streams of 64-QAM at CP 1/16, 2 of 16-QAM at CP
       1/8, 1 of QPSK at CP 1/4), each of 18 data symbols with M = 16, so
       one midamble and two data symbols after it. Under ``+TARGETS`` the
       weight time of the MIMO pass and of the midamble pass and the latency
       of every data symbol are checked
   * - ``test-top_mid_throughput_320``
     - ``midamble.throughput_320``, 125
     - four copies of one PPDU of 200 data symbols, 4x4 4096-QAM at CP 1/16
       with M = 16 (12 midambles each), 40 dB on 16 Rayleigh taps, 16 us
       apart as in ``targets.throughput``. No sample may be dropped, every
       beat and soft bit of every data symbol is checked, and so are the
       weight times and the latency
   * - ``test-top_mid_accuracy_320``
     - ``midamble.accuracy_320``, 124
     - the accuracy target's conditions (4x4 4096-QAM, CP 1/16, 16 taps,
       40 dB) over 200 data symbols with M = 32 on a static channel. The
       tap EVM is bounded by the model's and the ideal-timing model's, each
       plus 0.5 dB
   * - ``test-top_mid_doppler_320``
     - ``midamble.doppler_320``, ``doppler_nomid_320``, 124
     - the same at 100 Hz maximum Doppler, then the same channel with M = 0.
       The log ends with the table of block EVM below
   * - ``test-top_mid_range_80``
     - ``midamble.range_80``, 126
     - six short PPDUs whose headers give one data symbol more than the
       length limit (4 streams with M = 16 at each CP, 1 stream with M = 64
       at CP 1/16, 2 with M = 32 at CP 1/4, 3 with M = 16 at CP 1/8). Each
       must end with reason 2, no beat and ``mid_count`` 0, and
       ``CNT_HDR_RANGE`` must read 6. A PPDU with a midamble is received
       after them
   * - ``test-top_mid_limit_fast_80``, ``test-top_mid_limit_slow_80``
     - ``midamble.limit_fast_80``, ``limit_slow_80``, 127 and 128
     - one PPDU at the length limit, 4 streams of 16-QAM at CP 1/16 with
       M = 16 (399 data symbols, 24 midambles), at -20 and +20 ppm on 19
       equal Rayleigh taps (the delay-spread limit of 18 samples), 35 dB.
       The tap EVM is bounded as in the accuracy test
   * - ``test-top_mid_limit_cp8_80``
     - ``midamble.limit_cp8_80``, 129
     - the same at CP 1/8 (400 data symbols) and -20 ppm, on a first path
       with two thirds of the power and an echo 50 samples later
   * - ``test-top_mid_limit_cp4_80``
     - ``midamble.limit_cp4_80``, 130
     - the same at CP 1/4 (412 data symbols, 25 midambles) and +20 ppm,
       with the echo 113 samples later
   * - ``test-top_mid_streams_80``
     - ``midamble.streams_80``, 131
     - 1 to 4 streams with M = 16, 32, 64 and 16 (33, 33, 65 and 33 data
       symbols) at 512 points
   * - ``test-top_mid_streams_320``
     - ``midamble.streams_320``, 132
     - 1 to 4 streams with M = 64, 16, 32 and 16 (65, 17, 33 and 17 data
       symbols) at 2048 points
   * - ``test-top_mid_edges_80``
     - ``midamble.edges_80``, 133
     - 32 data symbols with M = 16 (one midamble, none at the end), 40 with
       M = 64 and 16 with M = 16 (none), and 33 with M = 32 (one midamble,
       then only the last data symbol)
   * - ``test-top_mid_abort_80``
     - ``midamble.abort_80``, 134
     - PPDU A (4 streams, M = 16, 24 data symbols) stops at the first
       sample of data symbol 15, the last before its first midamble, so it
       is aborted for the signal loss as the midamble arrives: reason 5, one
       abort beat and ``mid_count`` 0. PPDU B's STF starts 1184 samples
       after the cut, and B must be received
   * - ``test-top_mid_stall_80``
     - ``midamble.stall_80``, 135
     - the decoder is held for 30 us from the first sample of data symbol
       15 of a 2-stream PPDU with M = 16, so the reader stops while the two
       MID symbols and data symbol 16 arrive. The PPDU must be received.
       Weight times and latency are printed, not checked
   * - ``test-top_mid_overlap_80``
     - ``midamble.overlap_80``, 136
     - three PPDUs of 17 data symbols with M = 16 and no gap, so each STF
       enters while the midamble and the last data symbol of the PPDU
       before it are in flight (overlap check)
   * - ``test-top_mid_cfo_wrap_80``
     - ``midamble.cfo_wrap_80``, 137
     - two PPDUs of 2 QPSK streams with one midamble at +1.25 and -1.26
       MHz of CFO, where the STF angle wraps. The model resolves both
       without the 16-tone offset, so the MID reads with a bin offset are
       not reached

The length limits come from the model's copy of the air interface page's
rule. With four streams and M = 16 a PPDU may carry 399, 400 and 412 data
symbols at CP 1/16, 1/8 and 1/4. The rejected headers are sent over a
waveform of two data symbols, since the header alone decides. The echo
channels at CP 1/8 and 1/4 keep the first path the stronger one, so that
fine timing follows it, and they run with ``SMOOTH_OFF``. Smoothing would
turn the echo's phase slope of 35 and 80 degrees a tone into an EVM far
above the drift's share.

A PPDU that is aborted may have counted the midambles that the feeder took
before the abort. For an overflow or a signal loss the monitor therefore
bounds ``mid_count`` by the midambles whose window before the last MID
symbol had ended when the report arrived, and ``CNT_MIDAMBLE`` must equal
the sum of the reports' counts. In ``test-top_mid_abort_80`` that bound is
0, because the report comes about 3.7 N samples before the window ahead of
the last MID symbol ends.

At 100 Hz the EVM is set by the channel's ageing, raised by the MMSE's
noise enhancement, so the Doppler test compares design and model and holds
neither to a target. In the run with M = 0 the EVM passes 0 dB after about
80 symbols. The model saturates its equalized tones to the tap's 16 bits,
as the design does, and the design follows it to within 0.02 dB in every
block of both runs, so every check of both runs counts, the soft-bit signs
included (1,886 wrong-sign sure soft bits against a bound of 14,406, and 1
soft bit not saturated against 3,914, in ``make test-top_mid_doppler_320``),
and the hard decisions of
design and model differed by less than 0.01 %.

For example, ``test-top_mid_doppler_320`` printed this table (EVM in dB). In
the last column the model keeps the preamble's weights through every
midamble of the first run. The columns of the model within 16 bits repeat
the model's, which is saturated already.

.. list-table::
   :header-rows: 1

   * - Data symbols
     - Model
     - Model, 16 bits
     - Design
     - Model, M = 0
     - Model, M = 0, 16 bits
     - Design, M = 0
     - Model, preamble's weights
   * - 0 to 31
     - -10.94
     - -10.94
     - -10.95
     - -10.93
     - -10.93
     - -10.93
     - -10.94
   * - 32 to 63
     - -11.31
     - -11.31
     - -11.31
     - -4.06
     - -4.06
     - -4.06
     - -3.44
   * - 64 to 95
     - -10.76
     - -10.76
     - -10.76
     - -0.74
     - -0.74
     - -0.74
     - -0.07
   * - 96 to 127
     - -8.94
     - -8.94
     - -8.95
     - 1.21
     - 1.21
     - 1.21
     - 1.85
   * - 128 to 159
     - -9.28
     - -9.28
     - -9.29
     - 2.54
     - 2.54
     - 2.54
     - 3.15
   * - 160 to 191
     - -9.81
     - -9.81
     - -9.82
     - 3.71
     - 3.71
     - 3.71
     - 4.32
   * - 192 to 199
     - -16.78
     - -16.78
     - -16.76
     - 4.30
     - 4.30
     - 4.30
     - 4.84

The table gives the run of every midamble test with ``JOBS=2`` on the
working tree of the midamble branch, two simulations at a time beside other
jobs. Cycles and wall time come from the speed line, the EVM is the tap's
(model in brackets). The rows of ``test-top_mid_accuracy_320`` and
``test-top_mid_doppler_320`` come from a later run, with the model's tones
saturated to 16 bits, on a more heavily loaded machine.
``test-top_mid_throughput_320`` was run again with four PPDUs, in two
states, in a ``make test`` with ``JOBS=2`` pinned to two cores.

.. list-table::
   :header-rows: 1

   * - Make target
     - Cycles
     - Wall time (s)
     - Result
   * - ``test-top_mid_targets_80``
     - 251,464
     - 67.2
     - pass, -23.53 (-23.54); weight time 624 cycles for the MIMO pass and the
       midamble pass at every CP, worst latency 1039
   * - ``test-top_mid_targets_160``
     - 251,466
     - 122.8
     - pass, -23.86 (-23.86); weight time 1125 cycles for both passes, worst
       latency 1780
   * - ``test-top_mid_targets_320``
     - 251,467
     - 76.9
     - pass, -27.36 (-27.38); weight time 2118 cycles for both passes against
       2448 at CP 1/16, worst latency 3253 against 5256
   * - ``test-top_mid_throughput_320``
     - 2,622,433
     - 247.6
     - pass, -24.04 (-24.07); no sample dropped, 3204 symbols and 71 million
       soft bits compared with no sure soft bit of the wrong sign, 48
       midambles, every weight time 2118, worst latency 3253
   * - ``test-top_mid_accuracy_320``
     - 592,171
     - 216.5
     - pass, -22.94 (-22.97, ideal-timing model -22.97), every block within
       0.04 dB of the model
   * - ``test-top_mid_doppler_320``
     - 592,171 and 523,051
     - 207.4 and 67.2
     - pass, -10.23 (-10.22); with M = 0 0.77 (0.77), soft-bit counts
       printed only
   * - ``test-top_mid_range_80``
     - 280,840
     - 89.5
     - pass, six headers rejected with reason 2 and counted, the last PPDU
       received
   * - ``test-top_mid_limit_fast_80``
     - 1,286,703
     - 143.7
     - pass, -20.29 (-20.30, ideal-timing model -20.29), last block -20.18
       (-20.17)
   * - ``test-top_mid_limit_slow_80``
     - 1,286,653
     - 140.9
     - pass, -23.06 (-23.07, ideal-timing model -23.09)
   * - ``test-top_mid_limit_cp8_80``
     - 1,346,751
     - 160.0
     - pass, -14.35 (-14.36)
   * - ``test-top_mid_limit_cp4_80``
     - 1,507,977
     - 163.7
     - pass, -18.07 (-18.08)
   * - ``test-top_mid_streams_80``
     - 596,776
     - 100.3
     - pass, -20.99 (-20.99), 6 midambles
   * - ``test-top_mid_streams_320``
     - 487,915
     - 139.7
     - pass, -27.25 (-27.26), 4 midambles
   * - ``test-top_mid_edges_80``
     - 449,896
     - 72.4
     - pass, -24.80 (-24.79), 2 midambles
   * - ``test-top_mid_abort_80``
     - 152,104
     - 49.2
     - pass, A aborted with reason 5, one abort beat and ``mid_count`` 0, B
       received with -33.30 (-33.31)
   * - ``test-top_mid_stall_80``
     - 134,248
     - 35.8
     - pass, -35.62 (-35.62); the midamble's weight time was 3990 cycles and
       data symbol 14's latency 10,911 behind the stall
   * - ``test-top_mid_overlap_80``
     - 232,456
     - 85.1
     - pass, -24.92 (-24.94), each STF entered about 1030 cycles before the
       previous TLAST
   * - ``test-top_mid_cfo_wrap_80``
     - 161,896
     - 33.9
     - pass, -30.51 (-30.52), both received without the integer offset
       (flag bit 3 clear)

The weight former has since gained one stage. On that RTL
``test-top_mid_targets_80``, ``_160`` and ``_320`` pass with weight times of
625, 1126 and 2119 cycles for both passes and the same worst latencies, one
cycle more than the table gives for the weight time.

The model takes about 12 s of processor time to generate each 200-symbol
case at 2048 points (verification page), and the stimulus is kept while
its key holds. Under Verilator,
``verilate-test-top_mid_abort_80`` printed the same lines as the simulator.

Channel update tests
~~~~~~~~~~~~~~~~~~~~

The cases of ``dv/tests/cases/track.py`` are in ``dv/top/test_track.mk``. A
PPDU of a case takes ``track``, the decision-directed update that it must
be detected with (``enable`` and ``mu``), and ``track_during``, a second
value that is written into ``TRACK`` in the middle of the PPDU and that the
PPDU must not take. The model runs every PPDU with its ``track`` setting,
and the generator writes ``track.txt`` (verification page) for any case
that sets one of the two. Every check of the traffic flow applies.

With ``track.txt`` loaded, the traffic flow writes ``TRACK`` of the first
PPDU before ``CTRL``, and a second thread writes each later PPDU's value a
quarter symbol before its STF (``T0 - 3N/2`` samples into its pass), after
the previous PPDU's detection and before its own. It also writes the
``track_during`` values at the PPDU's middle sample. The flow waits for
that thread before it drains. At the end it reads ``CNT_TRACK_SKIP`` and
``CNT_TRACK_HOLD`` and checks them as in the table of checks. The
plusargs below add checks.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``+TRACK_SKIP_PER_PPDU``
     - ``CNT_TRACK_SKIP`` is also read before each ``TRACK`` write, so its
       growth since the last read is the previous PPDU's share, and each
       PPDU's share must match its own line. The case must leave enough gap
       for the previous PPDU's last update to be done by then
   * - ``+TRACK_HOLD_SEEN``
     - ``CNT_TRACK_HOLD`` must be above 0 at the end
   * - ``+TRACK_ABORT_PPDU=i``
     - the abort of case PPDU ``i`` must find refresh tones of it in
       flight: its report must leave at most 90 cycles after its last DATA
       tone on the debug tap, or the abort must cut one of its DATA symbols
       short on the tap
   * - ``+TRACK_TRAIN_WAIT_PPDU=i``
     - the LTF1 read of case PPDU ``i`` must have been ready while tones
       were in flight to their refresh writes, and every training read must
       start with none in flight (below)
   * - ``+TRAIN_START_CHECK``
     - every training read must start with no tone in flight to its refresh
       write, without a watched PPDU
   * - ``+TRACK_MID_HOLD_SEEN``
     - at least one MID read must have been held while tones were in flight
       to their refresh writes

The tap shows a tone after pilot tracking, where the updater takes it,
and the tone's refresh write lands 90 cycles later (``TRACK_LAT``,
``TRACK_LANE_REG`` and ``LANE_LAT`` of the specification). A report never
leaves before its abort, so a report within 90 cycles of the PPDU's last
DATA tone on the tap means that the refresh of that tone had not landed
when the abort came. A DATA symbol cut short on the tap means that the
reader was in a data pass, with the tones that it had just read still in
the loop.

The training-start monitor (``ane_tb_train_start``) watches the symbol
buffer's ``o_train``, ``o_ytone``, ``i_track``, ``i_fft`` and
``i_refresh_busy`` and the updater's ``o_busy`` and ``o_href`` inside the
block. It keeps its own copy of the specification's refresh-busy rule. A
tone is in flight from the cycle after an update-on DATA tone leaves
``o_ytone`` for ``TRACK_Y_DELAY`` (258) cycles, while ``o_busy`` is high,
and for ``TRACK_WR_LAT`` (64) cycles after each record. A training read
starts three cycles before its first pair on ``o_train``, and in that cycle
both the copy and ``i_refresh_busy`` must be low. For the watched LTF1 the
monitor takes the cycle in which the read could first have started, two
cycles after the FFT's last pair of the symbol and one after the previous
read's last tone. Its copy must show tones in flight there, so a change of
timing that removes the wait fails the test. It prints the wait and the
number of unskipped refresh records in flight at that cycle.

The monitor also prints every MID read with the cycle in which it could
first have started, one cycle after the FFT's last pair of the symbol and
after the previous read's last tone, and how long it was held from there.

The skip count cannot be matched exactly, because the gate compares the
design's fixed-point SINR with the threshold while the model compares its
own. The model therefore also counts, in each updated symbol, the data
tones whose lowest active SINR lies within 0.5 dB of the threshold
(``GATE_NEAR_DB`` in ``dv/model/track.py``), and the design's count may
differ from the model's by that many. In a case whose SINR lies far from
every threshold the bound is 0 and the match is exact. In
``track.toggle_80``, for example, PPDUs 0 and 2 (4x4 4096-QAM at 40 dB,
gate 19 dB) count 238 and 175 gated tones of their 3248 (464 data tones in
7 updated symbols), with 28 and 42 near the gate, and PPDUs 1 and 3 must
count none.

The debug tap also sums the EVM over the last ``evm_tail_symbols`` (32)
data symbols of each received PPDU, and every traffic run with DATA tones
on the tap writes ``evm.txt`` to its run folder: the design's and the
model's EVM over every data symbol (``design``, ``model``) and over the last
32 (``design_tail``, ``model_tail``), ``-`` where there is none.
``track_compare.py`` reads these files, and a file without a figure it
needs fails the target.

.. list-table::
   :header-rows: 1

   * - Make target
     - Case, seed
     - Stimulus and checks
   * - ``test-top_track_accuracy_320``
     - ``track.accuracy_320``, 141
     - the accuracy target's conditions (4x4 4096-QAM, CP 1/16, 16 taps,
       40 dB) over 200 data symbols with M = 32 and the update on (mu 4) on
       the static channel of ``test-top_mid_accuracy_320``. The tap EVM is
       bounded by the model's and the ideal-timing model's, each plus 0.5 dB
   * - ``test-top_track_doppler_320``
     - ``track.doppler_320``, 142
     - the same at 100 Hz maximum Doppler
   * - ``test-top_track_benefit_320``
     - ``track.benefit_both_320``, ``benefit_update_320``,
       ``benefit_none_320``, 143
     - one 100 Hz channel with 4 streams of 64-QAM over 200 data symbols,
       run three times: M = 32 with the update, the update alone, and
       neither. Over the last 32 data symbols the design's tap EVM of the
       first two runs must lie 10 dB and 6 dB below the third's. The second
       run gets ``+SOFT_BITS_PRINTED_ONLY`` (below)
   * - ``test-top_track_static_80``
     - ``track.static_on_80``, ``static_off_80``, 144
     - the requirements' accuracy case (4x4 4096-QAM, CP 1/16, 16 taps,
       40 dB) at 512 points, two PPDUs of 32 data symbols, with the update
       on (mu 4) and then off, both written into ``TRACK``. With it on the
       EVM may be at most 0.2 dB worse, in the model and in the design
   * - ``test-top_track_targets_80``, ``test-top_track_targets_320``
     - ``track.timing_80``, ``timing_320``, 145 and 146
     - the PPDUs of ``test-top_mid_targets_80`` with the update on. Under
       ``+TARGETS`` the weight time of the MIMO pass and of the midamble
       pass and the latency of every data symbol are checked
   * - ``test-top_track_streams_80``
     - ``track.streams_80``, 147
     - 1 to 4 streams at 512 points (6, 6, 18 and 6 data symbols, the third
       with M = 16), with mu 4, 3, 4 and 5
   * - ``test-top_track_streams_320``
     - ``track.streams_320``, 148
     - 1 to 4 streams at 2048 points, 5 data symbols each, mu 4
   * - ``test-top_track_toggle_80``
     - ``track.toggle_80``, 149
     - four PPDUs of 4x4 4096-QAM with 8 data symbols: update on, off, on
       with mu 6 and off written in its middle, off with on written in its
       middle. Under ``+TRACK_SKIP_PER_PPDU`` each PPDU's gated tones are
       checked
   * - ``test-top_track_abort_80``
     - ``track.abort_80``, 150
     - PPDU A (4 streams of 1024-QAM, 16 data symbols, update on, 40 dB,
       8 taps) is cut at the first whole block of N samples from ``T0``
       that starts inside data symbol 9, so the signal loss aborts it N
       samples later. The decoder is held for 25 us up to N/2 samples
       before the cut, so the reader is still catching up when the abort
       comes. A must end with reason 5 and one abort beat, with refresh
       tones in flight (``+TRACK_ABORT_PPDU=0``). PPDU B (2 streams of
       64-QAM, update on) starts its STF N/2 after the first silent block
       and must be received
   * - ``test-top_track_train_wait_80``
     - ``track.train_wait_80``, 157
     - PPDU A (4 streams of 1024-QAM, 8 data symbols, update on, 40 dB,
       8 taps) and PPDU B (2 streams of 64-QAM, update on) at once after
       it. The decoder is held from 15 us before A's last sample to 20 us
       after it, when B's LTF1 has arrived, so the reader reads A's last
       data symbols back to back and B's LTF1 is written while A's last
       symbol is read. Under ``+TRACK_TRAIN_WAIT_PPDU=1`` B's LTF1 must
       wait for A's tones in flight, and no training read may start with
       tones in flight. Both PPDUs must be received
   * - ``test-top_track_stall_2us_320``, ``test-top_track_stall_5us_320``
     - ``track.stall_2us_320``, ``stall_5us_320``, 151 and 152
     - the two-lane tests' PPDU (4x4 4096-QAM, 24 data symbols, CP 1/16,
       8 taps, 40 dB) with the update on and the decoder held for 2 or
       4.7 us from the data tones of symbol 1. The PPDU must be received.
       Each symbol and stream may have at most 0.5 % of its sure soft bits
       of the wrong sign, so an overwritten tone fails the test. The
       latency is printed and so is the recovery after the stall
   * - ``test-top_track_stall_10us_320``
     - ``track.stall_10us_320``, 153
     - the same with 10 us from symbol 12: received, or aborted by an
       overflow with one abort beat
   * - ``test-top_track_stall_mid_2us_320``,
       ``test-top_track_stall_mid_5us_320``,
       ``test-top_track_stall_mid_10us_320``
     - ``track.stall_mid_2us_320``, ``stall_mid_5us_320``,
       ``stall_mid_10us_320``, 158, 159 and 160
     - 4x4 4096-QAM, 48 data symbols with M = 16, CP 1/16, 8 taps, 40 dB,
       update on, with the decoder held for 2, 4.7 or 10 us from the data
       tones of symbol 10, so the catch-up reaches the midamble after symbol
       15. The soft-bit checks are those of the stall tests above, the
       10 us case may end in an overflow with one abort beat, and every
       training read is checked under ``+TRAIN_START_CHECK``. Latency,
       midamble weight times and MID read holds are printed. Not part of
       ``make test``
   * - ``test-top_track_stall_mid_5us_off_320``,
       ``test-top_track_stall_mid_10us_off_320``
     - ``track.stall_mid_5us_off_320``, ``stall_mid_10us_off_320``, 159
       and 160
     - the same with the update off. Not part of ``make test``
   * - ``test-top_track_stall_mid_10us_1ss_320``
     - ``track.stall_mid_10us_1ss_320``, 161
     - the 10 us case with one stream, so each midamble is one MID symbol.
       A MID read must be held by refresh tones in flight
       (``+TRACK_MID_HOLD_SEEN``)
   * - ``test-top_track_stall_mid_10us_1ss_off_320``
     - ``track.stall_mid_10us_1ss_off_320``, 161
     - the same with the update off, without the hold check. Not part of
       ``make test``
   * - ``test-top_track_hold_80``
     - ``track.hold_80``, 154
     - 4 streams of 1024-QAM, 16 data symbols, 40 dB, 8 taps, update on,
       with the decoder held for 20 us from data symbol 3, about three
       symbol periods. The framer's FIFOs hold little more than one symbol
       of 1024-QAM, so the reader falls about two symbols behind and then
       reads back to back. ``CNT_TRACK_HOLD`` must be above 0
       (``+TRACK_HOLD_SEEN``), and the latency is printed
   * - ``test-top_track_throughput_320``
     - ``track.throughput_320``, 155
     - the four back-to-back PPDUs of ``test-top_mid_throughput_320`` (4x4
       4096-QAM, 200 data symbols, M = 16) with the update on. No sample
       may be dropped, every beat and soft bit of every data symbol is
       checked, and so are the weight times and the latency
   * - ``test-top_track_throughput``
     - ``track.throughput``, 156
     - the requirements' throughput run (50 PPDUs of 200 data symbols, 4x4
       4096-QAM, 16 us apart) with M = 16 and the update on. Weight time
       and latency are printed. Not part of ``make test``

In the update-alone run of ``test-top_track_benefit_320`` the block EVM
rises from -13.3 dB in symbols 0 to 31 to -1.4 dB at the end, so many
64-QAM decisions are wrong. Design and model each feed their own decisions
back into ``H``, and small differences of rounding grow into different
channel estimates. The sure soft bits of the wrong sign rise from 828 in
symbols 0 to 31, within one in a thousand, to 7817 in symbols 32 to 63 and
66,244 in symbols 160 to 191, 201,589 in all against a bound of 8559,
while the block EVM of the design stays within 0.02 dB of the model's.
That run therefore prints its wrong-sign and saturation counts instead of
checking them, and every other check of it counts. The run with midambles
restarts ``H`` every 32 symbols and keeps every check (5937 wrong against
8522), and the run without tracking has no such feedback (43 wrong
against 8488).

With a decoder stall in the case, the target monitor prints a catch-up
line after the latency of every data symbol: the worst latency and its
symbol, and the first later symbol whose latency is back within 4 cycles
of data symbol 0's, or the latency at the last symbol if none is. The
stall cases leave data symbol 0 before the stall, so its latency is the
steady one.

Two choices of these cases come from the first runs on the design. With
16-QAM in the hold and abort cases, 15 us stalls never made the reader
read back to back (``CNT_TRACK_HOLD`` stayed 0), because the framer's
FIFOs took up most of the stall, so both cases moved to 1024-QAM. The abort
case's stall was then lengthened from 20 to 25 us, which moved A's report
from 886 cycles after its last DATA tone on the tap, when every refresh
had landed, to 65 cycles after it. The abort case does not
test the rule that a training read waits for the refresh tones, because
PPDU B's first training read comes thousands of cycles after the abort.
No stimulus at the top level can bring a training read closer to an abort
than the refresh loop, since the next LTF1 needs its FFT pass after the
abort (known issues page), so the symbol buffer's unit test covers that
case. ``test-top_track_train_wait_80`` makes the rule act where it can, on
the tones of the last data symbol before the next PPDU's LTF1. With the
stall ending 20 us after A's last sample, B's LTF1 was written 250 cycles
before A's last tone left ``o_ytone``, was ready in the cycle after it and
waited 348 cycles.

Verilator
---------

The same testbench runs under Verilator 5.052, which counts the line and
branch coverage that the simulator does not. The targets live in
``dv/top/verilator.mk`` and are not part of ``make test``.

.. list-table::
   :header-rows: 1

   * - Make target
     - What it does
   * - ``verilate-top``
     - builds the design and the testbench into
       ``build/verilator_top/obj_run``
   * - ``verilate-test-<test>``
     - runs one top-level test (``verilate-test-top_bpsk_80`` for example)
       with the stimulus, seed and plusargs of ``test-<test>``, in
       ``build/verilator_top/run``
   * - ``verilate-test-top``
     - runs every top-level test and summarizes them against
       ``dv/known_issues.txt`` as ``make test`` does
   * - ``verilate-coverage-top``
     - the same with ``--coverage-line --coverage-user`` in
       ``build/verilator_top/cov``, then merges the runs with
       ``verilator_coverage`` into ``coverage.dat`` and ``coverage.info``
       and prints the line and branch figures of ``rtl/``

The build uses ``--timing --assert --x-assign fast`` and compiles the
generated C++ at ``-O1`` with one job per core. The default ``-Os`` took
four times longer to build for the same run speed. Each run gets
``+verilator+seed+<seed>`` and ``+verilator+error+limit+1000``, so that it
reports every error instead of stopping at the first. The main that
``--binary`` generates then exits 0 whatever the errors were, so the build
brings its own main (``ane_tb_main.cpp``). It exits 1 after any ``$error``
or failed assertion, and when the run ends without ``$finish``.

Two things differ from the simulator. Verilator has two states, so
``a_known_controls`` and ``a_known_payload`` cannot fail under it. Also,
Verilator 5.052 can keep the first of two non-blocking writes to one
variable in a time step when a loop in a suspended process makes them. The
APB host hit this in ``test-top_registers``. Back-to-back accesses in a loop
lost PSEL, so the reads of unmapped addresses saw no PSLVERR. The host now
releases PSEL and PENABLE on the falling clock edge, which leaves the bus
unchanged at every rising edge.

For the comparison, both flows ran on one copy of the tree, so the design,
the model and the testbench were the same. Every one of the 22 top-level
tests passed under both, and every line that the testbench prints (reports,
counts, EVM, check counts, PASS line) was identical apart from the speed
line. The machine has 8 cores and is shared with other jobs. A quiet
machine had a load average of about 4, a busy one 9 to 28.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
   * - ``verilate-top``, quiet machine
     - 49 s (Verilator 12 s, C++ 35 s)
   * - the same build at ``-Os``, quiet machine
     - 214 s (C++ 201 s)
   * - ``verilate-top``, busy machine
     - 90 to 194 s
   * - ``verilate-top`` with coverage
     - 117 s quiet, up to 346 s busy
   * - ``verilate-test-top``, ``JOBS=3``, build included, busy
     - 7 min 32 s
   * - the 22 tests under the simulator, ``-j3``, at the same time
     - 3 min 38 s
   * - ``verilate-coverage-top``, ``JOBS=4``, build included
     - 6 min 16 s

.. list-table::
   :header-rows: 1

   * - Run
     - Cycles
     - Cycles per second
   * - ``verilate-test-top_bpsk_80``
     - 84,131
     - 11,757 quiet, 7,100 to 7,700 beside other runs
   * - ``test-top_bpsk_80`` under the simulator
     - 84,131
     - 14,565 quiet, 6,118 busy
   * - the other 20 traffic tests under Verilator, busy
     - 40,787 to 874,076
     - 6,224 to 8,481
   * - ``top_bpsk_80`` with coverage, busy
     - 84,131
     - 3,628 to 4,939

``make verilate-coverage-top`` measured 89.0 % of lines and 94.6 % of
branches over 22 top-level tests before ``make coverage`` existed. The
coverage figures of the project are now those of ``make coverage``, over
the unit and top-level tests together, in the verification page.

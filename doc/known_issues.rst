Known issues
============

The receiver runs every feature of the specification end to end. Every
test of ``make test`` passes except ``test-lane_mux_both``, which drives
the lane input mux with both of its sources in one cycle, a case that the
specification excludes (weaknesses), and the six tests of section Tests
that fail. No data corruption or hang is known.
The items below are weaknesses found by tests, proofs or reasoning, and
work that was not run. ``make test`` reads failing tests from
``dv/known_issues.txt``, which holds these seven.

Tests that fail
---------------

``test-top_null_pilot_80`` and ``test-top_null_pilot_mimo_80`` run PPDUs
through a channel with a null on a pilot tone. Every PPDU is received and
its header is right, but the design's tap EVM lies 1.2 dB above the
model's (-34.31 dB against -35.52 dB, and -31.86 dB against -33.08 dB),
past the bound of 0.5 dB. The excess sits on the two tones beside the
null, where ``|H|`` is about 4 LSB. In the one-stream case it comes from
the specified word lengths, not from a fault. The model, given the
design's own ``H`` records and data bins, reproduces the design's EVM to
-58 dB, so every stage after the estimator follows the specified
arithmetic. The model's EVM with the design's 16-bit FFT bins alone is
0.95 dB worse than with exact bins, and with the design's ``H`` alone, which
is rounded to one bin LSB, 0.36 dB worse. Over twelve seeds the two
roundings together cost 0.5 dB on average and up to 1.9 dB, because two
tones of four symbols dominate the figure. In the two-stream case with a
midamble and the update, the same two roundings explain 0.43 dB of the
1.22 dB, and the rest was not traced (the midamble pass, the refresh
records and the H store were not checked on this case).

Four tests of the FFT window on long channels fail on the fine-timing
rule (specification, symbol timing). Every PPDU of them is received.

* ``test-top_long_equal_320``: on equal taps at the CP 1/4 limit at 2048
  points and 35 dB the design's ``T0`` differs from the model's on 5 of 12
  PPDUs, by -8 to +86 samples, because the design's metric comes from a
  CORDIC magnitude and a quantized reference and the energy of such a
  channel is nearly flat against the choice's share. One PPDU lies 222
  samples after the first path (the model's 136). The tap EVM is
  -23.79 dB against a bound of -25.62 dB (the ideal-timing model's
  -26.62 dB plus 1 dB), with 106 hard-decision errors against the model's
  5. The model itself reaches -25.73 dB, 0.11 dB inside the bound.
* ``test-top_long_cp8_80`` and ``test-top_long_cp8_320``: on equal taps at
  the CP 1/8 limit at 10 dB the report's ``T0`` must lie in the window
  budget of 0 to 2 and 0 to 8 samples after the first path. It lay 3 to 5
  samples late on 3 of 24 PPDUs at 80 MHz, and between 25 samples before
  and 32 after the first path on 6 of 16 PPDUs at 320 MHz, as the model's
  does. The tap EVM equals the ideal-timing model's in both (-14.08 and
  -14.24 dB against -14.07 and -14.22 dB).
* ``test-sync_long``: in 4 of its 8 long-channel cases (equal taps at the
  CP 1/8 limit at 160 MHz and at the CP 1/4 limit at every bandwidth) the
  rule puts ``T0`` 4 to 9 samples after the first path, past the budget of
  0 to ``N/64`` less the drift. The design gives the golden model's ``T0``
  exactly in every case.

Targets
-------

Every target of the requirements is met: the sustained throughput, weight timing
and latency by the top-level tests, the accuracy by the EVM tests, and
360 MHz by static timing of the synthesized block. ``make synth`` passes
on the whole block at commit ``136ac27``, the RTL of this release, with
the present constraints (+76 ps in the estimate of synthesis, +385.6 ps by
static timing at SS). A first run beside a full ``make test`` was stopped
by the machine's out-of-memory killer; the run that passed shared the
machine only with tests started after its synthesis step.

Every unit of the layout list passes ``make pnr`` on the present
constraints, judged for setup and hold at both WC and BC. The channel
updater's proof against its RTL holds from a reset of two cycles on,
which is narrower than the other units' proofs from any power-up state,
because without a reset the checker gives no answer (implementation page,
section Results). The lane input mux has no register and is timed only in
the block.

On the former constraints, without the load and driving cells,
``ane_llr_framer`` synthesized alone (``make synth
SYN_TOP=ane_llr_framer``) failed static timing at SS by 294.2 ps, on a path
from its ``i_abort`` port, with the SDC's 500 ps input budget, into a
FIFO's read logic through a gate that drives unbuffered macro pins.
``ane_wstore`` alone failed it by 292.1 ps, from its ``i_wwr`` port into unbuffered macro address pins. These runs
alone were not repeated on the present constraints. Both units meet the
clock in the block and after layout (implementation page, section Units
synthesized alone). Registering those inputs would cost a cycle of the
abort and of the weight write and was not done.

Before layout, synthesis leaves 23,830 pins at SS over the libraries' slew
limit, almost all macro inputs that it does not buffer, and a hold slack of
only +0.9 ps at FF at a data pin of a register-file macro. Layout buffers
and repairs both, and every routed unit meets setup and hold at WC and BC
(implementation page).

Weight times of the top-level tests that were not rerun after the weight
former gained a stage (the throughput runs and the midamble runs other than
the target tests) are quoted in the verification and testbench pages as
measured, one cycle below what the present RTL gives.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Weakness and reason
   * - Channel update
     - The weight store proof with refresh writes (``wstore_refresh``)
       assumes that no context entry is freed while a refresh of its PPDU
       is in flight. The refresh loop drops a tone only at the updater's
       input, so a refresh of an aborted PPDU still lands in its bank. The
       last updated symbol of a received PPDU is read long before the PPDU
       ends, and ``test-top_track_abort_80`` aborts a PPDU with refreshes in
       flight and receives the next one, with ``a_refresh_own_bank``
       watching, but nothing proves the assumption at the top.
   * - Channel update
     - The join check of the bin delay line (``a_join_match``) reads the
       tags from a copy of the line that only simulation sees, with the
       same pointers and enables, because synthesis would drop a tag
       column of the RAM that no logic reads. A fault confined to the bins'
       own macros is therefore left to the testbenches' compare of the new
       ``H`` with the model.
   * - Channel update
     - With the update off the pilot tracker still sends every DATA tone to
       the updater, which drops it, so that path toggles without use.
   * - Channel update
     - A lost refresh record does not stop the reader. The hold also
       releases when the refresh pointer shows a later symbol, so a tone
       whose record never came would be read with stale weights once the
       next symbol's records arrive. The top level's
       ``a_refresh_before_read`` and the updater's ``a_symbol_complete``
       flag this in simulation, but the hold itself does not prevent it.
   * - Channel update
     - Tones of a symbol that makes no update (the last data symbol of a
       PPDU and the one before a midamble) still pass through the updater
       and keep the refresh-busy flag up. When the reader runs back to back
       after a decoder stall, a midamble read or the next PPDU's LTF1 read
       can therefore start up to about 350 cycles late, against about 170
       spare cycles a symbol at 2048 points. The stall tests
       (``test-top_track_stall_*``) pass with it, and
       ``test-top_track_train_wait_80`` measured a wait of 348 cycles for
       the next PPDU's LTF1 at 512 points. With a midamble every 16 and the
       decoder held in data symbol 10, the first MID read waited 312 cycles
       after a 4.7 us stall and 348 after a 10 us stall, and none waited
       with the update off (``test-top_track_stall_mid_*``, verification
       page). With four streams the four MID symbols hide the wait. With one
       stream it adds to the backlog: midamble 1's weights came 4139 cycles
       after its last sample against 2682 with the update off, and the
       catch-up took 14 symbols against 7, with the PPDU received and no
       overflow. The plan's remark that this wait matters only after an
       abort does not hold for this RTL.
   * - Refresh loop
     - The refresh pointer's 64-cycle delay is a delay line of 30-bit flops
       without reset (1,920 flops). Its valid bit is control state, which a
       fill counter masks until the line has refilled after reset.
   * - Lane input mux
     - With a training record and a refresh record in one cycle, which the
       specification excludes and ``a_one_source`` flags, the mux forwards
       the refresh record in its lane and the training record in the other
       (``test-lane_mux_both``, a listed known issue).
   * - H store
     - The refresh mark of the H store's write stage feeds only an
       assertion, so synthesis removes it. Planted fault 47 on that line is
       killed by a testbench check of the mark, not through the ports.
   * - Planted faults
     - ``draw.py`` fed the shuffle with ``yes N`` for rows 1 to 39, whose
       bytes barely depend on the seed, so those draws were close to one
       fixed order. Rows 40 to 47 use a hashed source (mutants page). No
       planted fault lands in the refresh loop or the lane input mux, whose
       unit tests came after the draw, or in the top level, which is not
       drawn from. Of rows 52 to 59, drawn from the fine-timing lines of
       this release, two come from a pool narrowed by a name pattern chosen
       after the first draw, row 59 from the whole of ``ane_fine_timing.sv``
       because none of its changed lines is drawable, so the wiring of the
       second metric carries no planted fault, and row 58 in the reference
       names ``test-sync`` by hand, because the draw assigns the file to
       ``test-fine_timing``, whose stand-in metric ignores the reference.
   * - Fine timing
     - The T0 rule still misses some long and dense channels
       (specification, symbol timing, which gives every figure of ``make
       study-sync_t0``). A faded first path of a sparse channel is skipped
       when it falls below the clip of 1/16 of the peak or holds less than
       the share that the choice leaves out: in up to 5 of 40 receptions per
       channel and bandwidth on four antennas and 9 to 16 on one, the
       skipped path holding up to 0.28 of the power at 320 MHz (-9.4 dB of
       leak). With one or two antennas, runs of noise and sidelobes still
       pull ``T0`` ahead of equal taps at the CP 1/16 and 1/8 limits, in up
       to 2 of 40 receptions at 160 MHz and 6 to 8 of 40 at 320 MHz, by up
       to 304 samples (-6.0 dB). On equal taps at the CP 1/4 limit ``T0``
       sits a median of 3 to 44.5 samples after the first path, more than
       the backoff leaves for a late ``T0``, so with the worst drift of a
       512-symbol PPDU the first taps would leak; at 320 MHz 10 of 40
       receptions leak more than -32.4 dB even on four antennas.
   * - Fine timing
     - The share of the dense runs for three active antennas (5/32) lies
       between those for two and four and was not measured: ``make
       study-sync_t0`` plays one, two and four antennas. The choice of
       15/16 at 320 MHz was set while the clip was 1/32 of the peak and was
       not measured again at the clip of 1/16.
   * - Fine timing
     - On equal taps the energy of the window is nearly flat against the
       choice's share, so the design's ``T0``, whose metric comes from a
       CORDIC magnitude and a reference of 8-bit phases, can differ from
       the golden model's by tens of samples (up to 86 in
       ``test-top_long_equal_320``). The top-level tests therefore compare
       the report's ``T0`` with the model's within the channel's length on
       such channels, and the unit tests, whose golden model has the same
       word lengths, compare it exactly.
   * - Fine timing
     - The verdict now leaves fine timing 212, 425 and 852 samples after
       the label ``p + N`` (it was W - 1 labels), so the ingress buffer
       holds more of a PPDU before the LTF1 read: by that timing, for a
       peak on the first path at 2048 points, the LTF1 window starts about
       3,190 samples behind the newest sample at the verdict, against the
       4,080 of the overflow check. A PPDU that also waits for a context
       entry has that much less room. The back-to-back and stall tests
       (``test-top_two_lane_*``, ``test-top_throughput``,
       ``test-top_mid_throughput_320``) pass with no overflow; no test
       looks for the smallest gap that still fits.
   * - Fine timing
     - A lone STF in strong noise can be confirmed. With the STF 3 dB
       above the noise, 71 of 400 at 80 MHz on one antenna and 15 of 100
       at 320 MHz on four passed all three tests, and 22 of 100 at 320 MHz
       at 6 dB on one antenna (``make study-sync_confirm``). The noise behind the STF
       then holds nearly the STF's power, so the level test passes, and on
       one antenna the noise metric has peaks far above ``2 F``. The
       phantom PPDU ends with a bad header, and a PPDU whose STF arrives
       before the receiver is armed again is missed
       (``dense_sweep.lone_m1_80`` of ``make study-top_dense``). From 10
       dB on none was confirmed.
   * - Fine timing
     - A continuous tone 10 dB above the noise is often confirmed (31 of
       32 at tone 100.5 on one antenna at 320 MHz, 10 of 32 at tone 5 on
       four antennas at 160 MHz, ``make study-sync_confirm``), because the
       noise lifts its metric above ``2 F``. From 20 dB on none was. The
       receiver then asks for a header and aborts on it. Narrowband
       interference handling is later work.
   * - Fine timing
     - An STF followed by another signal at its power, such as random
       samples from a colliding transmitter, is confirmed in 14 to 27 %
       of cases on a flat channel and in 57 to 65 % with four antennas on
       equal taps at the CP 1/4 limit (``make study-sync_confirm``). Only
       the ratio band can reject it, and a band narrow enough to would
       lose LTFs at low SNR. Such a confirmation ends with a bad header.
   * - Fine timing
     - Below 10 dB per-tone SNR, on channels of equal taps at the CP 1/8
       and 1/4 limits, the ratio band loses up to 14 % of the detected
       PPDUs on one antenna at 3 dB (specification, symbol timing). Their
       peak sits high on its noise, and the label N later does not.
   * - Fine timing
     - On channels of equal taps at the CP 1/4 limit the largest label of
       the search window can be a sidelobe after the last path. In ``make
       study-sync_confirm`` 3 or 4 of 200 PPDUs at 320 MHz on one antenna
       at 10, 20 and 30 dB, and 1 and 2 of 400 at 160 MHz at 10 dB, were
       confirmed on such a peak. The T0 rule's starts reach ``W - 1``
       labels before the peak, so ``T0`` can still fall back onto the
       channel, but ``make study-top_dense``, the sweep of the design that
       lost 3 PPDUs at 20 and 30 dB at 320 MHz this way, was not run again
       on the present rule.
   * - Fine timing
     - The search starts 3N/32 samples after the detector's STF run ends. A
       channel whose delay spread keeps the run going more than 3N/32 past
       the STF would start the search after the first LTF path. On 114
       equal taps at 80 MHz the search started only 3 to 35 samples ahead
       of the first path (``test-top_dense_80``).
   * - Fine timing
     - The two 256-sample references make the unit the largest of the
       block (630,988 cells and 98,730 registers by ``make synth
       SYN_TOP=ane_fine_timing``, against 373,734 with one reference), and
       their 1,024 shared sign bits drive nets of about 128 readers, which
       synthesis leaves over the slew limit (230 pins at SS) for layout to
       buffer.
   * - Channel estimator
     - At 2048 points the header pass ends 4221 cycles after the last sample
       of LTF2, 1341 cycles after the HDR's last sample, so the HDR read
       waits at its gate and the header request ends 3536 cycles after the
       HDR (``make test-top_targets_320``). The
       specification's header timing includes this wait. By the unit
       pages' latencies most of the time is the wait of the LTF2 read for
       the integer-CFO verdict of LTF1 (about 1250 cycles) and the noise
       pass (1039 cycles); this split is inferred, not traced.
   * - Channel estimator
     - The 48-bit accumulators of the integer-CFO metric add in one stage
       behind the ``first`` select, the worst path of the synthesis
       estimate, and the same unit's 17 x 20 multiply and the qdB
       converter's multiply feed an adder or compare in the same stage.
       Static timing meets the clock with margin (implementation page), but
       these stages break the one-stage-per-multiplier habit of the rest.
   * - Channel estimator
     - The reset value of ``SMOOTH_THRESH`` keeps smoothing on up to about
       50 samples of rms delay spread at 512 points, where the three-tone
       bias is far above the noise at high SNR. Such systems should write a
       lower value.
   * - Symbol buffer
     - The reader does not start the next symbol's pilots while the current
       data tones finish, so after a 45 us decoder stall the soft-bit stream
       runs back to back for 1280 cycles and then at about 70 % until the
       backlog is gone (``test-top_stall_recovery_80``).
   * - Feeder and FFT
     - The FFT processes all four lanes whatever the antenna mask, so a
       masked antenna still costs power.
   * - Symbol buffer and weight store
     - The even and odd halves of 1024 and 960 words each sit on macros of
       2048 words, so the two memories use twice the macros of the
       one-lane design, each about half full (16 and 64 macros by
       ``make synth SYN_TOP=ane_symbuf`` and ``SYN_TOP=ane_wstore``). The
       platform has no 1024-word macro.
   * - SINR report
     - The report adds the two lanes' SINR tone by tone and relies on the
       lanes running in step, which an assertion checks but the logic does
       not handle.
   * - Ingress buffer
     - The half that holds a sample follows the live FFT size, so a carrier
       commit scrambles the buffer's contents. This is safe only because a
       commit waits until no PPDU is in flight and the detector restarts.
   * - Sequencer
     - A PPDU held at the header gate and a newer PPDU waiting for its
       entry cannot both exist at the top level, because the detector
       honours its arm input. ``test-sequencer`` forces that state and
       checks the wait-count order, the overflow aborts and the release, and
       the ``sequencer.order`` proof covers it with detections allowed while
       MLTF4 is held.
   * - Fine timing
     - When ``p + N`` lies inside the search window, the RSSI is latched at
       the window's end, so it also covers samples after the LTF up to that
       label. This happens only for a detection less than about 0.2 N
       before ``T0``, or a false one (sync page).
   * - Sequencer
     - The issuer recognises its PPDU by the 8-bit number alone. A
       descriptor of an aborted PPDU that the feeder held while 256 newer
       PPDUs were numbered would be taken as live. It needs the feeder to hold
       one offered descriptor while 256 PPDUs are acquired, and no test
       makes it.
   * - Sequencer
     - The issuer ends a PPDU when ``dsym + 1`` equals ``n_sym``. A second
       header verdict for the same PPDU with a smaller ``n_sym`` would run
       it past the end. The framer sends one header request per PPDU, so
       this needs a fault elsewhere, and the sequencer proof assumes it.
   * - Sequencer
     - The loss limit is referred to the preamble, which chain 0 sends
       alone, so a PPDU of several streams arrives at about ``n_ss`` times
       the RSSI. At CP 1/16 and ``LOSS_SHIFT`` 3, such a PPDU that loses
       only its last data symbol is caught at every alignment of the
       sub-blocks only when it arrives below about twice the RSSI
       (specification, PPDU cut short). At four times the RSSI the last
       window keeps enough signal in about a quarter of the alignments, and
       the cut must be about N/32 samples longer. No test runs that case.
   * - Channel tracking
     - Midambles alone do not hold a fast channel. At 100 Hz maximum
       Doppler, 4x4 4096-QAM at 320 MHz and 40 dB with a midamble every 32
       symbols, the design's EVM over the PPDU is -10.2 dB
       (``test-top_mid_doppler_320``), set by the channel's ageing between
       midambles. The decision-directed update gains only 0.37 dB there
       (-10.60 dB, model -10.60 dB, ``test-top_track_doppler_320``).
   * - Channel update
     - The design's update costs more than the model's double-precision
       update on a static 4096-QAM channel, where the gate now passes
       most data tones. ``test-top_track_static_80`` measured 0.09 dB
       worse with the update on in the design and 0.02 dB in the model,
       against the limit of 0.2 dB, and ``test-top_track_accuracy_320``
       lies 0.10 dB below the model (0.03 dB without the update). Where
       the design's update loses that 0.07 dB was not studied. The static
       target holds at the reset step (mu 4) only: at mu 2 the model's
       update costs 0.81 dB on the static test's channel, because the
       gate passes most 4096-QAM tones (accuracy page, section Gate
       threshold).
   * - Interface
     - The readies come from flops, so a transfer at the clock edge that
       first samples reset low is accepted and lost with the rest of the
       state (interface page, section Reset).
   * - RAM wrapper
     - The RAM enables of the weight store and the H store come from
       registers that hold their power-up state until the first clock edge
       of reset, so at that edge a RAM can be written at any address. No
       word is read before it has been written after reset, so nothing
       depends on it. The wrappers' address-range checks start after the
       first edge for this reason. With a random start state they fired
       there in ten top-level tests before that change.

Verification limits
-------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Limit and reason
   * - ``test-top_track_throughput``
     - The 50-PPDU run with midambles every 16 and the update on is its own
       target, outside ``make test``, because a second run of about 33
       million cycles does not fit the two-core CI time. It passed with
       the present gate thresholds (README).
   * - Channel update skip count
     - ``CNT_TRACK_SKIP`` is compared with the model's gated tones within
       the tones whose SINR lies within 0.5 dB of the gate, because the
       design gates on its own fixed-point SINR. The bound is loose on most
       runs (3321 near the gate where design and model differ by 221 in
       ``test-top_track_accuracy_320``), but tight in the run with
       midambles of ``test-top_track_benefit_320``, 30 tones apart against
       a bound of 33. There design and model feed their own decisions into
       ``H`` for 31 symbols at a time, so their SINR can differ by more
       than 0.5 dB on a tone, and a small change of either could fail
       that check without a fault.
   * - ``test-top_track_abort_80``
     - The abort comes 65 cycles after PPDU A's last DATA tone on the tap,
       25 cycles inside the refresh loop, by a stall length chosen from
       the first runs. A change of the reader's timing can move it out, and
       the test then fails on its in-flight check rather than passing
       without the situation. PPDU B's training reads come thousands of
       cycles after the abort.
   * - Training start after an abort
     - The part of the training-start rule that keeps a training read off
       the refresh tones of an aborted PPDU is tested by the symbol
       buffer's unit test only, because the situation cannot arise at the
       top level. A PPDU can be aborted only until the feeder starts the
       next PPDU's LTF1. An overflow aborts the PPDU whose samples the
       feeder still needs, the signal-loss check follows the newest PPDU
       only until 16 samples past its last sample, and the header aborts come
       before any data symbol. The reader drops the aborted PPDU's symbols
       at once, so its refresh tones have all landed 348 cycles after the
       abort (``TRACK_Y_DELAY``, ``TRACK_LAT`` and ``TRACK_WR_LAT``). The
       next LTF1 then needs N/2 feed cycles and N/2 cycles out of the FFT,
       at least 512 cycles at 512 points, before it is in a bank. The unit
       test's writer is faster than the FFT, which is how it reaches the
       case. ``test-top_track_train_wait_80`` tests the rule where it can
       act at the top level: PPDU B's LTF1 is written while PPDU A's last
       data symbol is read, and waits for that symbol's tones, which pass
       the updater without an update. No unskipped refresh record was in
       flight when that LTF1 was ready.
   * - Update-alone run of ``test-top_track_benefit_320``
     - Its soft-bit signs are printed, not checked. Design and model feed
       their own decisions back into ``H``, and with the EVM at -13 to
       -1 dB many decisions are wrong, so they drift apart (201,589
       wrong-sign sure soft bits against a bound of 8559, the block EVM
       within 0.02 dB). Its EVM bound and counters are checked. The run
       with midambles is checked and uses 5937 of its bound of 8522.
   * - ``test-top_rank_deficient_high_80``
     - The sign check is weak on PPDUs with more streams than the channel's
       rank. The model calls many soft bits sure from its SINR while its own
       EVM on those streams is about +15 dB. The test passes with 16
       wrong-sign sure soft bits against a bound of 31.
   * - Header-pass noise variance
     - The top-level tests use the header's SINR only to choose the sure
       soft bits, so they cannot tell the present estimate from the former
       one (at most 0.13 dB apart on the cases run). ``test-chest`` checks
       it against the true value.
   * - ``cg_bank.x_bank.bank_0_x_other_busy``
     - Hit once, by ``test-top_bank_overlap_80`` with the decoder ready on
       5 % of cycles. A change of latency could lose it, and
       ``make coverage`` would then fail.
   * - Formal proofs
     - The framer's order is proved for the packer and for the output side
       with free stand-in FIFOs, so order through ``ane_fifo`` rests on
       ``test-common_fifo``. The symbol buffer is proved at 512 points only
       and assumes the feeder's bank-release rule. The sequencer is proved
       with ENABLE set, no carrier commits, and each event source pulsing at
       most once in 16 cycles. Four planted faults break their proofs only
       in the induction step, with no concrete trace. The refusal of a
       carrier commit is covered by ``test-sequencer``, ``test-csr`` and
       ``test-top_commit_refused_80`` only, because the sequencer proof
       makes no commits.
   * - Coverage
     - ``make coverage`` runs 29 tests, the cheapest set that keeps every
       counted line, branch and required cover bin of a run of the 85
       tests of the former list on commit ``cc09ea1`` (verification page).
       The tests left out hit 71 informational cover bins that the set
       misses. 30 further tests were last measured on ``869f5a7``, and the
       model's self-test, the throughput run and the eleven long midamble
       and channel-update tests have never run under coverage, because at
       about 4,000 cycles a second under Verilator they would take hours.
       That these add no point is reasoned from the shorter tests of the
       same flows, not measured. A test added later joins the coverage run
       only when it is added to ``COV_SET``. Verilator 5.052 never counts
       the line points of branches that return from a function, so those
       line points are excluded and their branch points are kept.
   * - Gate-level simulation
     - ``make gatesim`` decodes two short PPDUs with the netlist of the
       final RTL, one of them with the update on, but does not measure the
       requirement targets, because the wrapper ties the internal
       weight-pass flags that the testbench reads to zero. The update case
       has no midamble, which would need 17 data symbols and double its
       13 minutes, and the training-start monitor, which probes inside the
       block, is left out of the netlist runs.
   * - CI time
     - On two cores ``.ci/run`` took 84 minutes (5,035 s, commit
       ``04607b5``) with nothing else running, far past the aim of half an
       hour and inside the 120-minute limit, because every top-level test
       now simulates the second timing reference of fine timing (the
       50-PPDU throughput run at 15,913 cycles a second). It took 33
       minutes (1,984 s, commit ``f5ab348``) on release 1.0.4 with
       synthesis, a layout and a sweep beside it, 25 minutes on
       ``970b4e7`` of release 1.0.3 and 72 minutes on ``c036b1b`` of
       release 1.0.2. The 50-PPDU throughput run simulated at 31,369,
       43,651 and 12,267 cycles a second in those three runs, so the
       figure depends on the machine and its load as well as on the
       size of the design.
   * - Fine-timing split
     - The split of the fine-timing unit into four modules is proved equal
       to the former single module by ``make equiv-fine-timing`` with
       Yosys's equivalence passes (unbounded), with the shared blocks as
       black boxes that are compared only at their instances. The team's
       equivalence checker gave no answer on it within 1500 s in two runs,
       so the proof rests on the open tools alone. It proves the split as
       committed. The present unit, whose confirmation has changed since,
       is not compared with the former module; its layout is proved
       against its own RTL by ``make pnr``.
   * - Dense channel tests
     - On channels of equal taps the design's timing reference, turned
       through a 14-bit step and an 8-bit phase table, can put the peak on
       another path than the model's exact one. ``test-top_dense_80``,
       ``_320`` and ``_lone_80`` therefore accept the report's ``T0``
       within the channel's length of the model's and its CFO within a
       quarter of a tone, and print the SNR report without checking it.
       Soft bits, tap EVM, the header and the counters are checked as
       everywhere.
   * - ``make study-top_dense``
     - After a lost PPDU the testbench checks the next PPDU's header taps
       under the lost PPDU's number, which floods the log with taps not in
       the model and, past the cap of 20 printed errors, hides other
       errors of that run. The report's RSSI tolerance of 4 qdB is also
       missed by 5 to 7 qdB on dense channels with one or two antennas,
       because the model measures the STF and the design an N-sample block
       near the LTF. The sweep is a report, not a test, and counts such
       PPDUs as wrong rather than failing.
   * - Pilot tracker weighting
     - The top-level EVM cases cannot tell the SINR weighting of release
       1.0.1 from the former one: the two rules move the model's EVM by at
       most 0.01 dB on them. ``test-tracker`` tells them apart on PPDUs
       whose pilots are faded on every stream, where a copy of the former
       tracker fails 29,454 of 178,640 checks.
   * - Doppler test
     - In the run without midambles the channel has aged past 0 dB EVM by
       the end of the PPDU. Since the model saturates its tones as the
       design does, that run's sign and saturation checks hold (1,886
       wrong-sign sure soft bits against a bound of 14,406) and are checked
       like those of every other run. The model saturates its equalized
       tones to the tap's 16 bits, as the design does, and in
       ``test-top_mid_doppler_320`` the design's EVM was -10.23 dB against
       the model's -10.22 dB with midambles and 0.77 dB against 0.77 dB
       without. The two printed counts (1,886 against a bound of 14,406,
       and 1 against 3,914) were within their bounds there, but the check
       is still off.
   * - Midamble reads at a CFO wrap
     - No top-level case reads MID symbols with the 16-tone bin offset,
       because the model applies the offset only between 1.10 and 1.32 MHz
       and the CFO-wrap case with midambles does not reach it.
       ``test-symbuf`` reads MID symbols with both 16-tone offsets.
   * - Midamble count of aborted PPDUs
     - The monitor checks a report's ``mid_count`` exactly for received
       PPDUs, and for an aborted PPDU only that it is no more than the
       midambles whose preceding window had ended when the report came.
   * - Midamble weight time under a stall
     - During a decoder stall the midamble pass waits for the reader, and
       its weight time (3990 cycles in ``test-top_mid_stall_80``, 4139 in
       ``test-top_track_stall_mid_10us_1ss_320``) is printed and not
       checked.
   * - Weight store proof with midambles
     - The ``wstore`` proof stands a model in for the symbol buffer's
       reader, with the two lanes in step inside it, as the estimator runs
       them. That the real read gate waits for the midamble count rests on
       the symbol buffer's own proof and ``test-symbuf``. The proof needs
       bitwuzla and a one-step induction, and preparing the design takes
       about two minutes.
   * - Sequencer proof with midambles
     - The proof harness assumes that the framer requests each header once,
       which narrows the environment of the sequencer's proved properties.
   * - Symbol buffer proof
     - Listing LTF2, MLTF1 to MLTF4 and MID explicitly in the harness's
       region functions, instead of leaving them to the default branch,
       makes the induction fail at an HDR start whose values all match. The
       same functions prove alone, so the harness keeps the default form.
       The cause was not found.
   * - Unknown values in unit tests
     - A planted fault that wrote unknown words into the H store survived
       its unit test, whose compares used ``!=``, which never fires on an
       unknown value. ``test-hstore`` now compares with ``!==``. The other
       18 unit testbenches have been swept for the same weakness since, and
       166 compares changed in 16 of them (verification page, section
       Unknown values in compares). Every test still passes. Valid signals
       that select the cycles to check were not changed, so an unknown
       valid is taken as no beat. The units that a test starts from a
       random state run in two states there and never put out an unknown
       value in that test.
   * - Fine-timing unit test
     - The metric stand-in does not check the reference taps of either
       reference or the timing of the second hypothesis's enable, the CFO
       is checked only for phase steps of 0 and pi, and only the number of
       RSSI latches is checked, not their timing. The share of the dense
       runs by antenna count is tested only by the stand-in's hand-built
       cases: the vectors of ``test-sync`` come out the same with and
       without it. ``test-sync_long`` plays one draw per case.
   * - Two-lane stall tests
     - The stall and header-hold placements of ``test-top_two_lane_*`` and
       ``test-top_catchup_*``/``test-top_hdr_hold_*`` come from timing
       measured on the present design, and their make targets check that the
       hold or stall really took effect. A large change of the reader or
       header timing would need them set again. An overwritten tone shows
       only through soft bits that no longer match the model.
   * - Header pass
     - The target monitor prints the header-pass time and the end of the
       header request but checks no bound on them, because the
       specification sets none on the pass and gives the request's end as
       an estimate. The read gate's assertions in the symbol buffer and the
       soft bits check that the HDR read waits for the pass.

Not built or not run
--------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Model cases ``corner.dead_antenna``, ``corner.rank_deficient``,
       ``corner.no_gap``, ``corner.spread_limit_80``, ``corner.cfo_wrap_pos``,
       ``corner.cfo_wrap_neg``, ``mimo.qam4096_80``, ``mimo.qam4096_80_ppm``,
       ``mimo.qam4096_320_ppm`` and ``mimo.throughput_320``
     - No make target runs them. The top-level targets of the same kind
       (``test-top_dead_antenna_80``, ``test-top_rank_deficient_80``,
       ``test-top_overlap_80``, ``test-top_spread_limit_80``,
       ``test-top_cfo_wrap``, ``test-top_accuracy_*_320``,
       ``test-top_throughput``) use their own cases.
   * - Other users of the one-read, one-write RAMs
     - ``test-sync_collide`` runs the packet detector with a register-file
       model that returns an unknown word when a read meets a write of its
       address, and in every cycle after the one that follows a read. The
       other users of the one-read, one-write wrapper (``ane_fifo`` among
       them) were not run with that model. By reading, ``ane_fifo`` uses a
       read word only in the cycle after its read.

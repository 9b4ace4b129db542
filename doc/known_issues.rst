Known issues
============

The receiver runs every feature of the specification end to end, and every
test of ``make test`` passes. No data corruption or hang is known. The items
below are weaknesses found by tests, proofs or reasoning, and work that was
not run.
``make test`` reads failing tests from ``dv/known_issues.txt``, which holds
none at present.

Targets
-------

Every target of the requirements is met: the sustained throughput, weight
timing and latency by the top-level tests, the accuracy by the EVM tests,
and 360 MHz by static timing of the synthesized block and by ``make pnr`` on
every unit. One figure is missed. On the RTL of release 1.0.1,
``make synth`` exits non-zero because the estimate of synthesis misses the
clock by 7 ps, on a 50-bit subtraction into ``k_part_r`` in
``g_lane[0].u_herm_inv.u_kl`` (two adds of ``u_wform`` miss it by 5 and 4
ps). Static timing of the same netlist meets the clock at SS by 242.7 ps,
and ``ane_herm_inv`` meets setup at WC by 147.7 ps after layout. The
inverter's RTL is that of release 1.0, whose run met the estimate by 54 ps,
so the miss is the estimate's movement between runs. A run at high effort,
the second attempt, outgrew the machine's memory (21.7 GB) and was stopped.
Splitting the subtraction over two cycles would need a spare cycle of the
inverter's schedule and was not done.

The whole block was synthesized (``make synth``) and simulated at gate
level (``make gatesim``) on commit ``ded16b7``. A review after it changed
the packet detector (a copy of each delay line's read word) and the weight
former (one bit fewer in the H delay line). Both units were laid out again
on the final release RTL and pass, and the netlists of the other changed
units were shown unchanged (implementation page), but the whole block was
not synthesized or simulated at gate level again.

Before layout, synthesis leaves 20,485 pins at SS over the libraries' slew
limit, almost all macro inputs that it does not buffer, and a hold slack of
-4.7 ps at the data pins of register-file macros. Layout buffers and repairs
both, and every routed unit meets setup at WC and hold at BC (implementation
page).

The midamble feature is in the RTL and tested at the top level, but it has
not been synthesized or laid out. That closure is planned with the
decision-directed update, which completes channel tracking.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Weakness and reason
   * - Fine timing
     - On channels longer than the CP 1/16 delay-spread limit, which CP 1/8
       and 1/4 allow, a path more than W - 1 samples (18, 36, 73) ahead of
       the window of most energy is not followed, whatever its share. With
       Rayleigh paths of 0.3, 1 and 0.3 at 0, 40 and 112 samples at 512
       points, ``T0`` sat a median of 40 samples late and the worst leak
       into a CP 1/4 PPDU was -5.9 dB (``make study-sync``). A longer energy
       window failed at 2048 points on far sidelobes of the correlator.
   * - Fine timing
     - On uniform Rayleigh channels at the CP 1/16 limit at 2048 points the
       rule put ``T0`` 1 to 24 samples late in 20 model draws (1 and 9 in
       ``test-top_drift_fast_320`` and ``_slow_320``). Only the energy share
       bounds it there, not a sample count.
   * - Fine timing
     - The search starts 3N/32 samples after the detector's STF run ends. A
       channel whose delay spread keeps the run going more than 3N/32 past
       the STF would start the search after the first LTF path.
   * - Fine timing
     - The 256-sample reference makes the unit about four times the cells
       of the 64-sample version (370,949 cells and 64,669 registers by
       ``make synth SYN_TOP=ane_fine_timing``), and its 512 shared sign bits
       drive nets of about 128 readers, which synthesis leaves over the slew
       limit for layout to buffer.
   * - Pilot tracker
     - ``make synth SYN_TOP=ane_pilot_track`` stops in its report check on
       a synthesis note that ``o_eq`` carries x from ``data_phase_r`` before
       the first data tone after reset. The value is never valid then, and
       the register is data, so it has no reset.
   * - Channel estimator
     - At 2048 points the header pass ends 4367 cycles after the last sample
       of LTF2, 1487 cycles after the HDR's last sample, so the HDR read
       waits about 430 cycles at its gate and the header request ends 3680
       cycles after the HDR (``make test-top_targets_320``). The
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
   * - H store
     - The H store is written by the MIMO pass and every midamble pass, but
       its reader, the decision-directed update, is not built yet. Its read
       port is tied off at the top, so synthesis would remove the store, and
       only ``test-hstore`` shows that it keeps what it is given.
   * - Sequencer
     - The issuer ends a PPDU when ``dsym + 1`` equals ``n_sym``. A second
       header verdict for the same PPDU with a smaller ``n_sym`` would run
       it past the end. The framer sends one header request per PPDU, so
       this needs a fault elsewhere, and the sequencer proof assumes it.
   * - Channel tracking
     - Midambles alone do not hold a fast channel. At 100 Hz maximum
       Doppler, 4x4 4096-QAM at 320 MHz and 40 dB with a midamble every 32
       symbols, the design's EVM over the PPDU is -10.2 dB
       (``test-top_mid_doppler_320``), set by the channel's ageing between
       midambles. The decision-directed update is the planned remedy and is
       not built.
   * - Interface
     - The readies come from flops, so a transfer at the clock edge that
       first samples reset low is accepted and lost with the rest of the
       state (interface page, section Reset).

Verification limits
-------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Limit and reason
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
     - The model's self-test and four top-level tests that were measured to
       add no point are left out of ``make coverage`` (verification page).
       ``test-top_throughput`` is not in ``make test``, so it is not in the
       coverage run either, and that it adds no point is reasoned from its
       PPDU, which ``test-top_throughput_short`` also runs, not measured. Verilator 5.052 never counts the line
       points of branches that return from a function, so those line points
       are excluded and their branch points are kept.
   * - Gate-level simulation
     - ``make gatesim`` decodes one PPDU with the netlist of the final RTL
       but does not measure the requirement targets, because the wrapper
       ties the internal weight-pass flags that the testbench reads to zero.
   * - CI time
     - The throughput run is back in ``make test``, and the midamble tests
       add about 35 minutes of one core. On the shared machine, with six
       cores for the run and seven other engineers' jobs on the rest, the
       test phase of ``.ci/run`` took 64 minutes of wall time. The
       simulations of the top-level tests alone summed to 231 minutes of
       wall time there. On release 1.0.1 without the midamble tests,
       ``make test`` took 44 minutes and ``make coverage`` 41 minutes on two
       cores of the loaded machine. From these figures we estimate that a
       machine with only two cores would need roughly 120 to 130 minutes
       for the whole of CI, past its 120-minute limit, and one with eight
       cores under an hour. The whole of CI was not run on two cores. Neither the half-hour aim nor the two-core case is
       met. The longest items are the 50-PPDU run on one core (about 25
       minutes unloaded) and the stimulus of the long midamble tests
       (about 20 minutes of one core).
   * - Fine-timing split
     - The split of the fine-timing unit into four modules is proved equal
       to the former single module by ``make equiv-fine-timing`` with
       Yosys's equivalence passes (unbounded), with the shared blocks as
       black boxes that are compared only at their instances. The team's
       equivalence checker gave no answer on it within 1500 s in two runs,
       so the proof rests on the open tools alone.
   * - Pilot tracker weighting
     - The top-level EVM cases cannot tell the SINR weighting of release
       1.0.1 from the former one: the two rules move the model's EVM by at
       most 0.01 dB on them. ``test-tracker`` tells them apart on PPDUs
       whose pilots are faded on every stream, where a copy of the former
       tracker fails 29,454 of 178,640 checks.
   * - Doppler test
     - The reference model does not limit its equalized tones to the 16 bits
       of the design's tap, so where the EVM is poor the design's saturated
       tones look better than the model's. At 100 Hz the design's EVM is 0.8
       dB better than the model's with midambles and 3.6 dB better without,
       which makes the model-plus-0.5-dB bound loose there. Against the
       model limited to 16 bits the design lies within 0.2 dB (0.4 dB
       without midambles). In the run without midambles the channel has
       aged past 0 dB EVM, so that run prints its wrong-sign and saturation
       counts instead of checking them (testbench page).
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
       its weight time (3990 cycles in ``test-top_mid_stall_80``) is printed
       and not checked.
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
       unit testbenches were not swept for the same weakness.
   * - Fine-timing unit test
     - The metric stand-in does not check the reference taps or the timing
       of the second hypothesis's enable, the CFO is checked only for phase
       steps of 0 and pi, and only the number of RSSI latches is checked,
       not their timing.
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

Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and a second reading of the plan added four
cases. The later change to a two-lane training path (two-path FFT, two MMSE
lanes) was reviewed the same way, and its findings are R12 to R14. The
channel-tracking change (midambles and the decision-directed update) was
reviewed by one reviewer with the requirements and the plan, and its one
finding is R15. When the midambles landed, the pilot tracker's longer delay
moved one figure of that review, which is R16. Each row is a failing case that was shown step by step, the fix that
the design carries, and the make target that covers it. A covering run
marked *not run* has no make target yet and is listed with the known
issues.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Sampling offset breaks MLTF despreading. At 320 MHz and 10 ppm the
       phase of a band-edge tone moves 0.075 rad per MLTF symbol, so stream
       2 leaks into stream 0 at -22.5 dB, and median 4x4 EVM at 40 dB SNR
       falls from -34.7 dB to -20.8 dB at 20 ppm.
     - critical
     - The estimator measures residual CFO and slope from the LTF copies,
       derotates each MLTF symbol by its predicted phase and slope before
       despreading, and passes the prediction to the tracker.
     - ``test-chest`` (sampling offset +-20 ppm), ``test-top_ppm_fast_80``,
       ``test-top_ppm_slow_80``, ``test-top_ppm_fast_320`` and
       ``test-top_ppm_slow_320`` (4x4 4096-QAM at 40 dB and -20 and +20
       ppm, tap EVM within 0.16 dB of the model at 512 and 2048 points)
   * - R2
     - Three-tone smoothing biases H where the phase ramps across tones.
       At 80 MHz the backoff and a 16-tap channel turn 0.28 rad a tone and
       EVM falls from -34.8 dB to -31.3 dB.
     - critical
     - The ramp measured on the LTF is removed before smoothing and not
       restored, since the tracker's prior holds it. Smoothing is bypassed
       above a delay-spread threshold.
     - ``test-chest`` (ramp removal, bypass), ``test-top_mimo_4x4`` (EVM on
       a 16-tap channel), ``test-top_smooth_on_80`` and
       ``test-top_smooth_off_80`` (one 16-tap channel smoothed and with
       ``CTRL.SMOOTH_OFF``, -26.58 and -25.29 dB, both within 0.02 dB of
       the model), ``test-top_spread_limit_80`` (uniform channel at the
       limit, tap EVM within 0.1 dB of the model and of the ideal-timing
       model)
   * - R3
     - At 2048 points the HDR read, and the DATA 1 read of a one-symbol
       PPDU, start before the weight pass has written the top tones, so the
       top pilots use weights two PPDUs old.
     - major
     - The weight former raises a per-bank flag at the end of each pass.
       The reader waits for it before HDR and before the first DATA symbol.
     - ``test-symbuf`` (flag interlock), ``test-top_mixed_320`` (2048-point
       PPDUs of 2 and 3 symbols), ``test-top_one_symbol_320`` (three
       one-symbol PPDUs, every header right, both four-stream PPDUs equal
       to the model in each half band, passes since the fine-timing search
       starts after the STF run).
   * - R4
     - The noise variance from the LTF difference is inflated by the slope
       between the copies, +8.5 dB at 320 MHz and 10 ppm, so SINR, soft-bit
       scale and the SNR report are off and the MMSE is over-regularized.
     - major
     - Phase and slope are removed before differencing.
     - ``test-chest`` (noise variance at +-20 ppm), the report's SNR in
       every top-level traffic test, ``test-top_snr_fast_320`` and
       ``test-top_snr_slow_320`` (30 dB, -20 and +20 ppm) and the four
       ``test-top_ppm_*`` tests (40 dB). Every ``snr_qdb`` was within 1 qdB
       of the model.
   * - R5
     - A detector rearmed only when the feeder took the last symbol misses
       the next PPDU's STF when a decoder stall holds the feeder (the 80 MHz
       ingress buffer holds 51 us).
     - major
     - Rearm when the live sample count passes the PPDU's last sample. A new
       PPDU waits in the acquisition register and the overflow check covers
       it.
     - ``test-sequencer`` (arming, acquisition register),
       ``test-top_stall_80``
   * - R6
     - At the +-1.25 MHz wrap the coarse CFO is 16 tones off about half the
       time and the PPDU fails as a bad header.
     - major
     - The estimator tests LTF1 for a -16, 0 or +16 tone shift. Every later
       symbol is read with that bin offset, which is exact because all
       window starts differ by multiples of N/16 samples.
     - ``test-sync`` (CFO across the range), ``test-chest`` (shift
       verdict), ``test-top_cfo_wrap`` (six PPDUs at the wrap, every
       ``T0`` equal to the model's)
   * - R7
     - A register soft reset would drop TVALID mid-handshake and could hang
       APB.
     - major
     - No soft reset. An enable bit stops arming and lets the PPDU in
       progress finish.
     - ``test-csr``, ``test-top_reset`` (reset in mid-traffic with a sample
       and an access in the first cycle after it)
   * - R8
     - The drift budget covered one direction only. A fast receive clock
       moves the window 22.7 samples earlier over a 512-symbol PPDU at 2048
       points and an echo inside the old limit brings about -27 dB of ISI.
     - major
     - The delay-spread limit is CP less backoff less worst drift, per CP
       and bandwidth (specification, operating limits).
     - ``test-top_drift_fast_320`` and ``test-top_drift_slow_320`` (512
       data symbols at 2048 points, +20 and -20 ppm, on a uniform 74-tap
       channel at the CP 1/16 limit, tap EVM within 0.04 dB of the model and
       of the ideal-timing model), ``test-top_long_fast_80`` and
       ``test-top_long_slow_80`` (64 symbols at 512 points)
   * - R9
     - The 50-PPDU throughput run is about 26 million cycles and cannot
       fit a ten-minute CI at a likely 10k to 50k cycles a second.
     - major
     - Measure simulation speed on the first top-level build, cache and
       reuse stimulus, budget the run.
     - simulation speed printed by every top-level test (testbench page).
       ``test-top_throughput`` runs the full 50-PPDU case on its own,
       outside ``make test`` and CI (25.9 million cycles in 996 s of
       simulation), with its stimulus kept under the build folder by a key
       of the model and the case. ``test-top_throughput_short`` (5 PPDUs)
       runs in ``make test``.
   * - R10
     - After a decoder stall the reader limits recovery, and 64-beat framer
       FIFOs leave idle gaps after each pause.
     - minor
     - 128-beat framer FIFOs per stream.
     - ``test-framer`` (pause threshold under backpressure),
       ``test-top_stall_recovery_80`` (after a 45 us stall the stream runs
       at full rate for 1280 cycles, then leaves gaps, and the last idle
       cycle comes 3023 cycles after the release, 3248 beats in 3487
       cycles)
   * - R11
     - The weight-timing bound at 2048 points assumed CP 1/16 only.
     - minor
     - The bound is given per CP. With the two-lane training path the
       target itself is met at every CP, so the bound is the symbol period.
     - ``test-top_targets_320`` (2118 cycles against 2448, 2592 and 2880
       at CP 1/16, 1/8 and 1/4), ``test-top_targets_80`` and ``_160``
   * - R12
     - The feeder's bank rule guarded the previous symbol's bank, but with
       the two-path FFT each window is written during its own flush. Read
       as "bank empty now", DATA 3 of a 2048-point PPDU slips 3688 cycles
       and overflows the 3456-cycle ingress slack. Read as "freed two
       symbols ago" with no check, a 4.7 us decoder stall in DATA 1 lets
       DATA 3 overwrite its unread tones.
     - critical
     - The feeder keeps one credit per bank and feeds symbol ``k`` only
       when the reader of symbol ``k - 2`` has released bank ``k mod 2``
       (about 540 cycles of margin at 2048 points and CP 1/16).
     - ``test-top_two_lane_ready_320`` (24 data symbols, decoder always
       ready, no overflow, weight time 2118 cycles), ``_stall_2us_320``,
       ``_stall_5us_320`` (the review's case), ``_stall_10us_320`` (every
       soft bit against the model) and ``_overflow_320`` (abort by overflow
       only), ``test-top_catchup_stall_80``, ``_160`` and ``_320``,
       ``test-feeder`` (credit rule), ``test-symbuf`` and ``make formal``
       (``symbuf.bank`` with the credit rule)
   * - R13
     - The ingress buffer needs three accesses in a cycle: during catch-up
       the feeder reads ``x[n]`` and ``x[n + N/2]`` while the input writes
       on 8 of 9 cycles.
     - major
     - Two halves of 2048 x 96 bits chosen by address bit log2(N/2), which
       adding N/2 always flips, so each half sees at most one read and one
       write per cycle.
     - ``test-ingress`` (pair reads every cycle while writing, at every
       size), ``test-top_sync_buffered_320`` (LTF1 complete in the buffer
       at the sync decision), ``test-top_hdr_hold_80``, ``_160`` and
       ``_320`` (catch-up after a header hold), ``test-top_catchup_stall_80``,
       ``_160`` and ``_320`` (catch-up after backpressure)
   * - R14
     - The estimator's accumulators, one row per tone, cannot take two
       tones per cycle. The MLTF2 and MLTF3 passes need two reads and two
       writes per cycle, and a two-tone word fails because ascending pairs
       on the negative side are (odd, even) bins.
     - minor
     - Even-tone and odd-tone halves with their own addresses.
     - ``test-chest`` (two tones per cycle over every occupied tone at 512,
       1024 and 2048 points, band edges and the pairs around DC, against
       the model)
   * - R15
     - Midambles lengthen the PPDU past the drift budget. At 2048 points,
       four streams, ``M = 16`` and 512 data symbols, 31 midambles add 155 N
       samples, so 20 ppm moves the window by 29 samples at CP 1/16 and 33
       at CP 1/4, against the 0.013 N (27) that the backoff and the
       delay-spread limit were set for. At CP 1/4 the last windows reach a
       sample into the next symbol, and at CP 1/16 a channel at the stated
       delay-spread limit gets ISI from about data symbol 395.
     - major
     - The header check rejects, as a bad header, a PPDU whose data and
       midamble samples exceed ``512 (N + C)`` at its own CP (399 data
       symbols at CP 1/16 with four streams and ``M = 16``).
     - ``test-sequencer`` (the limit and one symbol past it at each CP and
       stream count), ``test-top_mid_range_80`` (headers one symbol past
       the limit at each CP, rejected and counted),
       ``test-top_mid_limit_fast_80``, ``test-top_mid_limit_slow_80``,
       ``test-top_mid_limit_cp8_80`` and ``test-top_mid_limit_cp4_80``
       (PPDUs at the limit received, at +20 and -20 ppm on a channel at the
       delay-spread limit, EVM against the model)
   * - R16
     - The pilot tracker now holds data tones 248 cycles, not 182, so the
       loop from a weight read to its refresh write is about 350 cycles.
       Reading back to back after a decoder stall at 2048 points and CP
       1/16 with the update on, the top pilot of symbol ``s + 1`` is read
       about 130 cycles after its read in the data pass of ``s``, so the
       hold keeps the reader about 220 cycles a symbol, and catch-up after
       a stall shrinks from about 215 spare cycles a symbol to about 170.
     - minor
     - No change to the rule. The loop latency is a documented figure
       (``TRACK_WLOOP_LAT``, 347 cycles) with its own checks: its parity at
       elaboration, and every refresh write against the weight read of its
       tone at the top level.
     - ``test-top_track_hold_80`` (back-to-back reading after a stall,
       ``CNT_TRACK_HOLD`` must count), ``test-top_track_stall_2us_320``,
       ``_5us_320`` and ``_10us_320`` (catch-up time printed),
       ``test-symbuf`` (hold against a modelled refresh loop) and the
       ``symbuf_hold`` proof
   * - S1
     - The window follows the strongest path. With a path of a third of the
       power 60 samples before the strongest at 2048 points and CP 1/16,
       every window starts 28 samples late for the early path, about
       -20 dB of interference, and a model with the same rule hides it.
     - major
     - ``T0`` is placed by the energy on the second LTF copy of the lesser
       of two metrics, from two 256-sample references, not by one peak.
       Squares above a clip of twice the floor, and at least 1/16 of the
       peak, count only inside a run of N/64 labels that holds a share of
       the floor, larger as fewer antennas are active. ``T0`` is the
       latest start of a window of W labels that holds 31/32 of the largest
       energy at 80 and 160 MHz and 15/16 at 320 MHz. W is the CP 1/4
       delay-spread limit plus one, so the window spans every channel
       within the limits and ``T0`` follows an early path with a fair share
       of the energy at every CP. The specification (symbol timing) lists
       the errors that the rule still allows.
     - ``test-top_two_path_320`` (the review's case, ``T0`` on the first
       path, tap EVM within 0.04 dB of the ideal-timing model),
       ``test-top_long_three_80`` and ``_320`` and
       ``test-top_long_equal_80`` and ``_320`` (early paths up to the CP 1/4
       limit, tap EVM within 1 dB of the ideal-timing model),
       ``test-top_long_cp8_80`` and ``_320`` (``T0`` against the window
       budget), ``test-sync`` (two-path and limit cases),
       ``test-fine_timing`` (the edges of the rule),
       ``test-top_spread_limit_80``, ``test-top_sidelobe_320``,
       ``test-top_drift_fast_320`` and ``_slow_320``; the accuracy cases are
       also held to a model with ideal timing
   * - S2
     - Three PPDUs in flight. With the decoder stalled, PPDU 2 reuses PPDU
       0's context entry while PPDU 0 still waits in the framer FIFOs, and
       PPDU 0's second stream is lost.
     - major
     - An entry is freed only when the PPDU's last beat is accepted. A
       newly found PPDU waits in the acquisition register until its entry
       is free.
     - ``test-sequencer`` (acquisition register), ``test-top_three_ppdu``
   * - S3
     - A flush writes a bank without starting a symbol, so with a decoder
       stall it overwrites unread tones of the symbol two back.
     - major
     - The feeder starts a real window only on the credit of the bank its
       symbol will occupy (R12), so neither the window nor the flush that
       pushes it out can reach a bank still being read.
     - ``test-feeder`` (random bank release), the symbol buffer's
       overwrite assertion in ``test-symbuf`` and every top-level test
   * - S4
     - An abort during a header request leaves the header decoder with a
       partial request, and every later header is misaligned.
     - major
     - A started request is always completed with zero soft bits and its
       response is dropped by PPDU number (interface page).
     - ``test-framer`` (abort during a header request)

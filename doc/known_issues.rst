Known issues
============

The receiver runs every feature of the specification end to end, and the
tests below fail or stay unmeasured for the reasons given. ``make test``
reads the failing tests from ``dv/known_issues.txt`` and reports them as
known.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Make target
     - Reason
   * - ``test-top_spread_limit_80``
     - On a uniform 19-tap channel at the delay-spread limit (80 MHz, CP
       1/16) ``T0`` lands 4 samples after the first path, whose taps stay
       below three quarters of the peak. That is inside the 8-sample
       backoff, and the EVM is within 0.2 dB of the model, but it misses the
       test's 2-sample tolerance.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - Weights for all tones within one symbol period after the last MIMO
       training sample
     - Met at 512 and 1024 points (1119 and 2112 cycles, ``test-top_targets_80``
       and ``test-top_targets_160``). Missed at 2048 points, where MLTF4
       leaves the SDF FFT only as the DATA 0 window pushes it out and the
       1920-tone pass follows. ``test-top_targets_320`` measures 4493, 4637
       and 4925 cycles at CP 1/16, 1/8 and 1/4 against 2448, 2592 and 2880.
   * - Sustained throughput (50 PPDUs of 200 symbols, 4x4 4096-QAM at
       320 MHz, 16 us gaps)
     - Met in one run of ``make throughput`` (no sample dropped, every soft
       bit delivered, 25.9 million cycles in 809 s). That run is outside
       ``make test`` because of its length, and it used stimulus generated
       before the last change of the reference model's estimator. CI runs
       the five-PPDU ``test-top_throughput_short`` instead.
   * - Latency from a data symbol's last sample to its last soft bit
     - Met at every bandwidth and CP (worst 4602, 4746 and 5034 cycles at
       320 MHz against 5256, 5544 and 6120, ``test-top_targets_320``).
   * - EVM within 0.5 dB of the model on 4x4 16-tap channels at 40 dB SNR
     - Met on ``test-top_mimo_4x4``, ``test-top_throughput_short``, the
       +-20 ppm cases at 512 and 2048 points (``test-top_ppm_fast_80``,
       ``_slow_80``, ``_fast_320``, ``_slow_320``) and with smoothing on and
       off (``test-top_smooth_on_80``, ``_off_80``), and on the long PPDUs
       at +-20 ppm (``test-top_long_fast_80``, ``_slow_80``). At the
       delay-spread limit the EVM is 0.18 dB behind the model, and only the
       ``T0`` tolerance fails (above).

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Weakness and reason
   * - Fine timing
     - An early path below three quarters of the peak, or more than N/32
       samples ahead of it, is not followed, because a lower threshold or a
       longer back search lands on correlator sidelobes.
   * - Fine timing
     - The search starts 3N/32 samples after the detector's STF run ends.
       A channel whose delay spread keeps the run going more than 3N/32
       past the STF would start the search after the first LTF path. On the
       model's top-level cases the run ended at least 54, 127 and 247
       samples before ``T0`` at 80, 160 and 320 MHz.
   * - Fine timing
     - One PPDU of ``review.snr_320_slow`` run with seed 302 (not a make
       target) gave ``T0`` 64 samples early in the golden model, with and
       without the search start. The cause has not been found.
   * - Packet detector and fine timing
     - Synthesis was run by hand before the CFO-turned reference, the
       second CFO hypothesis and the search start were added, and has not
       been repeated.
   * - Channel estimator
     - The header pass's noise variance reads about 2 dB high with a strong
       late echo, because its second difference assumes a phase that is
       near linear over three tones. Only the header's soft-bit scale
       suffers.
   * - Channel estimator
     - The reset value of ``SMOOTH_THRESH`` keeps smoothing on up to about
       50 samples of rms delay spread at 512 points, where the three-tone
       bias is far above the noise at high SNR. Such systems should write a
       lower value.
   * - Symbol buffer
     - The reader does not start the next symbol's pilots while the current
       data tones finish, so recovery after a decoder stall is slower than
       the design review assumed.
   * - Feeder and FFT
     - The FFT processes all four lanes whatever the antenna mask, so a
       masked antenna still costs power.
   * - Weight store
     - Only the 80 MHz tone range is tested. The 1920-tone address map is
       checked by range assertions only.

Not built or not run
--------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Formal proofs of the framer, the symbol buffer, the weight-bank
       ping-pong and the return to search
     - Not written yet.
   * - Top-level cases of the model for a dead antenna, a rank-deficient
       channel and back-to-back PPDUs with no gap
     - The model generates them, but they have no make target yet.
   * - The drift case of the design review at full length (512 data
       symbols at +-20 ppm)
     - ``test-top_long_fast_80`` and ``_slow_80`` run 64 symbols, which
       gives 0.7 samples of drift instead of 6.
   * - Synthesis, layout and equivalence of the whole block
     - Not part of this release's make targets. Units were synthesized by
       hand during design, with no script committed, and no figure from
       those runs is claimed.
   * - Decoder-stall recovery
     - Measured by ``test-top_stall_recovery_80``: after a 45 us stall the
       stream runs back to back for 1280 cycles and then at about 70 % until
       the backlog is gone (3248 beats in 3487 cycles). It never returns to
       full rate before that, because the reader does not overlap the next
       symbol's pilots with the current data.

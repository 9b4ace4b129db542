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
   * - ``test-sync_earliest``
     - ``T0`` misses the earliest path in two cases. At -1.2 MHz (multi80)
       the coarse CFO is past 7 tones, so the unturned N/32 reference is used
       and the peak falls on a sidelobe 100 samples late. In early320 the
       strong early path lies 60 samples ahead, beyond the four-sample back
       search.
   * - ``test-top_mimo_4x4``
     - 62 sure soft bits have the wrong sign against a bound of 54, although
       the tap EVM (-25.08 dB) is inside its limit (-24.79 dB).
   * - ``test-top_cfo_wrap``
     - Every PPDU is received, but ``T0`` is 116 to 118 samples early at
       +1.25 and +1.26 MHz and 3 to 4 samples early at +-1.24 and -1.26 MHz,
       against a tolerance of 2.

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - Weights for all tones within one symbol period after the last MIMO
       training sample
     - Missed at 2048 points. MLTF4 leaves the FFT only when the DATA 0
       window pushes it out, and the 1920-tone pass follows, so the weights
       are ready about 4620, 4760 and 5050 cycles after the last MLTF4
       sample at CP 1/16, 1/8 and 1/4, against 2448, 2592 and 2880. This is
       an estimate, and no test measures it yet.
   * - Sustained throughput (50 PPDUs of 200 symbols, 4x4 4096-QAM at
       320 MHz)
     - Not measured. The model holds the case, but it has no make target
       because the run is too long for the CI budget.
   * - Latency from a data symbol's last sample to its last soft bit
     - Not measured by any test.
   * - EVM within 0.5 dB of the model on 4x4 16-tap channels
     - Met on the one 80 MHz channel of ``test-top_mimo_4x4`` (0.21 dB).
       The 320 MHz and +-20 ppm cases have not been run.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Weakness and reason
   * - Fine timing
     - An early path more than four samples ahead of the strongest one is
       not followed, because a longer back search lands on correlator
       sidelobes of up to 0.9 of the peak on multipath.
   * - Fine timing
     - Near the CFO wrap at 80 MHz the unturned 16-sample reference often
       peaks on a sidelobe. On the model's top-level stimulus 10 of 167
       PPDUs at 80 MHz had ``T0`` more than N/64 off the first tap.
   * - Fine timing
     - Line coverage and synthesis were measured before the reference was
       turned by the coarse CFO and have not been repeated.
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
       channel, the delay-spread limit at -20 ppm, back-to-back PPDUs with no
       gap, 4x4 at 320 MHz and at +-20 ppm, and 2048-point PPDUs with one
       data symbol
     - The model generates them, but they have no make target yet.
   * - The top-level testbench on the whole design under Verilator
     - Not run yet. The unit testbenches run under it.
   * - Decoder-stall recovery time
     - Not measured.

Accuracy budget
===============

The accuracy target compares the design's equalized-symbol EVM with the
double-precision model at 40 dB SNR on 4x4 i.i.d. Rayleigh channels with 16
taps, and allows 0.5 dB between them. We spend that margin on the fixed-point
steps of the receiver. Each step is inserted into the model on its own, on the
same channels and noise, and the change in EVM is its share of the budget.

The numbers below come from

.. code-block:: none

   python3 -m dv.model.accuracy --channels 6

which runs six channels at 80 MHz (512 points), four streams of 4096-QAM, CP
1/16, six data symbols, a 16-tap channel with a 1 dB per tap exponential
profile, SNR 40 dB per tone and antenna, 12-bit input, genie timing and CFO.
The SNR is the mean received signal power per tone and antenna over the noise
power per tone.

EVM
---

The EVM is the mean error power over every data tone, stream and symbol,
relative to the unit-power constellation. With four streams on four antennas
it is dominated by the few tones where the channel is nearly singular, so it
sits far above the median over tones. On these channels the median tone error
is about -33 dB while the mean is about -25 dB, and the mean moves between
channels by several dB. That is why the target is relative to the model on the
same channel and noise, never an absolute number.

.. list-table:: EVM in dB, input at -15 dBFS
   :header-rows: 1

   * - Model
     - Mean over 6 channels
     - Worst change
   * - Double precision
     - -24.90
     - 0
   * - FFT noise at 55 dB SQNR
     - -24.84
     - 0.17
   * - Equalized tones rounded to the Q8 grid
     - -24.90
     - 0.00
   * - Weights with a 12-bit mantissa per tone and stream
     - -24.88
     - 0.04
   * - Weights with a 16-bit mantissa
     - -24.90
     - 0.00
   * - FFT at 55 dB, Q8 grid and 16-bit weights together
     - -24.84
     - 0.17
   * - Acquired timing and CFO instead of genie
     - -24.90
     - 0.00

At the bottom of the input range (-30 dBFS) the 12-bit input costs about
1.1 dB against -15 dBFS in the double-precision model itself, and the fixed
point steps change the EVM by at most 0.11 dB.

The FFT's 55 dB SQNR bound is the largest item and uses about a third of the
margin. The Q8 grid costs nothing measurable, because a 4096-QAM level step
is 512 grid units. The weights need no more than a 12-bit mantissa for this
target. The rest of the margin is left for the estimator, the inverter and
the pilot tracker, whose word lengths are set on their unit pages. The 16-bit
rounding of the FFT bins is not yet in the model, because the FFT page's
scaling is not yet written.

Inverse residual
----------------

The Hermitian inverter computes ``P^-1`` by 2x2 Schur complements. We
emulate it with every 2x2 block rounded to ``W`` significant bits with its own
exponent, one reciprocal per block (saturated when the determinant rounds to
zero), and ``P`` normalized per tone to a power-of-two exponent. The residual
is the largest entry of ``|P P^-1 - I|`` per tone, over 4000 tones at
``sigma^2`` = -40 dB relative to a unit-power channel entry.

.. list-table:: Residual as median / 99th percentile / maximum over tones
   :header-rows: 1

   * - Channel
     - Condition of P (median, max)
     - W = 16
     - W = 18
     - W = 20
     - W = 24
   * - i.i.d. Rayleigh
     - 58, 8.7e4
     - 8.6e-4 / 8.3e-2 / 0.96
     - 2.1e-4 / 1.8e-2 / 0.32
     - 5.3e-5 / 5.1e-3 / 0.15
     - 3.4e-6 / 3.5e-4 / 5.4e-3
   * - Dead antenna (one row of H zero)
     - 7.7e4, 2.1e5
     - 1.3 / 75 / 2.0e3
     - 0.33 / 4.7 / 87
     - 0.081 / 0.79 / 22
     - 5.1e-3 / 0.053 / 0.50
   * - Rank 2 (two columns of H repeated)
     - 1.2e5, 3.3e5
     - 6.9e3 / 1.2e5 / 2.8e5
     - 1.9e3 / 1.2e5 / 5.7e5
     - 490 / 3.8e3 / 1.7e5
     - 31 / 220 / 370

The residual grows as the condition number times ``2^-W``, so a bound on it
only means something together with a bound on the conditioning. For the
i.i.d. case we propose a residual of at most ``2^-6`` for 99 % of tones at
``W`` = 18. With a dead antenna or a rank-deficient channel the regularization
term is the smallest eigenvalue of ``P`` and the Schur complement loses it in
the cancellation unless it is formed in a wider accumulator and renormalized
before the reciprocal. For those channels we therefore check the outcome
rather than the residual: finite weights, no overflow flag, and the EVM and
SINR of the remaining streams against the model (``corner.dead_antenna`` and
``corner.rank_deficient``).

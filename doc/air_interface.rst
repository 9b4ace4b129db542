Air interface
=============

This page defines the signal that the receiver expects, completely enough to
build a transmitter from it. Everything here is the project's own: sequences
come from the linear feedback shift registers below, not from any standard's
tables.

Numerology
----------

The tone spacing is 156.25 kHz and the useful symbol lasts 6.4 us at every
bandwidth, so the FFT size follows the bandwidth. Tone ``k`` is FFT bin
``k mod N``.

.. list-table::
   :header-rows: 1

   * - Carrier
     - 80 MHz
     - 160 MHz
     - 320 MHz
   * - Sample rate (Msps)
     - 80
     - 160
     - 320
   * - FFT size N
     - 512
     - 1024
     - 2048
   * - Edge tone k_max
     - 241
     - 481
     - 961
   * - Occupied tones (2 <= abs(k) <= k_max)
     - 480
     - 960
     - 1920
   * - Pilot tones
     - 16
     - 32
     - 64
   * - Data tones
     - 464
     - 928
     - 1856
   * - Valid samples per 9 clock cycles at 360 MHz
     - 2
     - 4
     - 8

Tones -1, 0 and +1 are never used. Pilots sit at ``k = +-(17 + 30 j)`` for
``j = 0 .. N_pilot/2 - 1``, the same 30-tone spacing in every mode. Pilot
index ``p`` counts the pilots in ascending tone order from 0. Every other
occupied tone is a data tone, and data tones are numbered in ascending tone
order from 0.

The data cyclic prefix is 1/16, 1/8 or 1/4 of N, chosen per PPDU by the
header.

.. list-table::
   :header-rows: 1

   * - CP
     - 1/16
     - 1/8
     - 1/4
   * - Symbol period
     - 6.8 us
     - 7.2 us
     - 8.0 us
   * - Clock cycles per symbol at 360 MHz
     - 2448
     - 2592
     - 2880

Sequence generators
-------------------

Two shift registers produce every sequence. Each starts from all ones, and
each step computes the output bit, shifts the register up by one and puts the
output bit in at the bottom.

.. list-table::
   :header-rows: 1

   * - Name
     - Length
     - Output bit of a step
   * - S9
     - 9 bits, period 511
     - ``s[8] xor s[4]``
   * - S7
     - 7 bits, period 127
     - ``s[6] xor s[3]``

A bit ``b`` maps to the value ``1 - 2 b``. The first output of S9 is bit
number 0. For example, S9's first outputs are 0, 0, 0, 0, 0, 1, 1, 1, 1, 0 and
S7's are 0, 0, 0, 0, 1, 1, 1, 0.

Frequency-domain sequences
--------------------------

**LTF.** The occupied tones are taken in ascending order and tone number
``n`` (counting from 0 at ``-k_max``) gets ``L[k] = 1 - 2 b9(n)``, where
``b9(n)`` is S9's bit ``n``. At 2048 points S9 wraps after 511 tones and
simply continues.

**STF.** Tones ``k = 16 m`` with ``2 <= abs(k) <= k_max`` carry QPSK. Taking
them in ascending order, STF tone ``n`` gets
``(1 - 2 b9(2n) + j (1 - 2 b9(2n+1))) / sqrt(2)``. The STF therefore repeats
every N/16 samples.

**Pilots.** Pilot ``p`` of stream ``i`` in the PPDU's symbol ``u`` carries
``L[k_p] (1 - 2 b7((u + i) mod 127))``, where ``k_p`` is the pilot's tone and
``b7`` is S7's bit. The HDR symbol is ``u = 0`` and data symbol ``d``
(counting from 0) is ``u = d + 1``.

Time-domain symbols
-------------------

A frequency-domain symbol ``X[k]`` becomes ``x[n] = sum_k X[k] exp(j 2 pi k n / N)``
for ``n = 0 .. N-1``. A cyclic prefix of ``C`` samples copies
``x[N-C .. N-1]`` in front. The receiver controls its gain through the
front end, so the transmitted level is free. The test models scale every
field to the same mean power per transmit chain.

PPDU format
-----------

.. list-table::
   :header-rows: 1

   * - Field
     - Samples
     - Content
     - Chains
   * - STF
     - N
     - 16 periods of N/16 samples
     - 0
   * - LTF
     - N/4 + 2N
     - Guard of N/4 samples (the last N/4 of the LTF symbol), then the LTF
       symbol twice
     - 0
   * - HDR
     - N/4 + N
     - One BPSK symbol, CP 1/4, pilots of stream 0 with ``u = 0``
     - 0
   * - MLTF1 to MLTF4
     - 4 (N/4 + N)
     - LTF coded by the Hadamard matrix, CP 1/4
     - 0 to n_ss - 1
   * - DATA
     - n_sym (C + N)
     - n_ss streams, CP from the header
     - 0 to n_ss - 1
   * - MID (optional)
     - n_mid (N/4 + N) after every M data symbols while data follows
     - MLTF1 to MLTF n_mid again, CP 1/4, no pilots
     - 0 to n_ss - 1

The MLTF symbol ``m`` (0 to 3) sends ``A[i][m] L[k]`` on every occupied tone
from chain ``i`` for ``i < n_ss``, with

.. code-block:: none

   A = [ +1 +1 +1 +1 ]
       [ +1 -1 +1 -1 ]
       [ +1 +1 -1 -1 ]
       [ +1 -1 -1 +1 ]

so ``H[:, i] = 1/4 sum_m A[i][m] Y_m[k] L[k]`` recovers column ``i``. Chains
above ``n_ss - 1`` stay silent in the MLTF and DATA fields. There are always
four MLTF symbols, whatever n_ss.

Midambles
---------

A PPDU may resend the MIMO training between its data symbols, so that the
receiver can follow a channel that changes during a long PPDU. The header's
midamble period ``M`` is 16, 32 or 64 data symbols, or zero for none. After
data symbol ``d`` the transmitter sends a midamble when ``M > 0``,
``(d + 1) mod M = 0`` and ``d + 1 < n_sym``. A PPDU whose ``n_sym`` is a
multiple of ``M`` therefore ends without a midamble, and one with
``n_sym <= M`` has none. A midamble holds ``n_mid`` MID symbols:

.. list-table::
   :header-rows: 1

   * - n_ss
     - 1
     - 2
     - 3
     - 4
   * - n_mid
     - 1
     - 2
     - 4
     - 4

MID symbol ``m`` (0 to ``n_mid - 1``) is MLTF symbol ``m`` again: chain ``i <
n_ss`` sends ``A[i][m] L[k]`` on every occupied tone, with CP 1/4 and no
pilots. The top-left 1x1 and 2x2 blocks of ``A`` are themselves Hadamard, so
``H[:, i] = 1/n_mid sum_m A[i][m] Y_m[k] L[k]`` recovers column ``i`` from
``n_mid`` symbols. The pilot sequence index keeps following the data symbol
index (``u = d + 1``), so a midamble does not advance it. A PPDU has
``n_midambles = floor((n_sym - 1) / M)`` midambles (zero when ``M`` is zero).

Symbol positions
----------------

Take ``T0`` as the first sample of the first LTF copy. Measured from ``T0``,
the first sample of each field is:

.. list-table::
   :header-rows: 1

   * - Field
     - First sample (CP included)
     - First sample of the useful part
   * - LTF copy 1, copy 2
     - 0, N
     - 0, N
   * - HDR
     - 2N
     - 2N + N/4
   * - MLTF m
     - 2N + (m + 1)(5N/4)
     - 2N + (m + 1)(5N/4) + N/4
   * - DATA d
     - 2N + 25N/4 + d (N + C) + b(d) n_mid (5N/4)
     - the first sample plus C
   * - MID symbol m of midamble j (j = 1 .. n_midambles)
     - 2N + 25N/4 + j M (N + C) + ((j - 1) n_mid + m)(5N/4)
     - the first sample plus N/4

Here ``b(d) = floor(d / M)`` is the number of midambles before data symbol
``d`` (zero when ``M`` is zero). Midamble ``j`` follows data symbol
``j M - 1``. The last sample of the PPDU is
``T0 + 2N + 25N/4 + n_sym (N + C) + n_midambles n_mid (5N/4) - 1``. The STF
starts at ``T0 - N - N/4``.

The data and midamble samples of a PPDU, ``n_sym (N + C) + n_midambles n_mid
(5N/4)``, must not exceed ``512 (N + C)`` at the PPDU's own CP, because the
receiver's drift budget covers that span from the LTF (specification,
operating limits). A header beyond it is rejected as out of range. At CP
1/16 with four streams and ``M = 16`` the limit is 399 data symbols.

Data mapping
------------

Each data tone of each stream carries ``m`` bits, one modulation for all
streams. The stream's bits for a symbol fill the data tones in ascending tone
order, ``m`` bits a tone. Within a tone, the first ``m/2`` bits go to the I
axis and the rest to the Q axis (BPSK puts its one bit on I and nothing on Q).

Each axis is Gray-coded pulse amplitude modulation with ``a = m/2`` bits. The
axis bits ``g[0] .. g[a-1]``, first bit most significant, are Gray-decoded
(``u[0] = g[0]``, ``u[t] = u[t-1] xor g[t]``) to an integer ``u`` and sent at
level ``2u - (2^a - 1)``. For example, 16-QAM axis bits 0,0 give -3, 0,1 give
-1, 1,1 give +1 and 1,0 give +3. Levels are scaled so that the constellation
has unit mean power, by ``1/sqrt(2 (M - 1) / 3)`` for ``M = 2^m`` points and by
1 for BPSK.

.. list-table::
   :header-rows: 1

   * - Code
     - Modulation
     - Bits per tone
   * - 0
     - BPSK
     - 1
   * - 1
     - QPSK
     - 2
   * - 2
     - 16-QAM
     - 4
   * - 3
     - 64-QAM
     - 6
   * - 4
     - 256-QAM
     - 8
   * - 5
     - 1024-QAM
     - 10
   * - 6
     - 4096-QAM
     - 12
   * - 7
     - reserved
     -

BPSK therefore sends bit 0 at -1 and bit 1 at +1, in DATA and in the HDR
symbol alike, while the training sequences use ``1 - 2 b``.

Soft bits follow the convention ``LLR = ln(P(b = 0) / P(b = 1))``, so a
positive value means a 0.

Header
------

The header carries 48 bits ``h[0] .. h[47]``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Values
   * - 1:0
     - n_ss - 1
     - streams 1 to 4
   * - 4:2
     - Modulation
     - code as in the table above, 7 reserved
   * - 6:5
     - Data CP
     - 0 = 1/16, 1 = 1/8, 2 = 1/4, 3 reserved
   * - 16:7
     - n_sym
     - 1 to 512, other values invalid
   * - 18:17
     - Midamble period M
     - 0 none, 1 = 16, 2 = 32, 3 = 64 data symbols
   * - 31:19
     - LDPC fields
     - passed to the decoder unchanged
   * - 47:32
     - CRC
     - over bits 31:0

The CRC uses the polynomial ``x^16 + x^12 + x^5 + 1``. A 16-bit register
``r`` starts at all ones and takes ``h[0]`` to ``h[31]`` in that order: with
``f = d xor r[15]`` for the incoming bit ``d``, ``r`` shifts up by one and is
XORed with 0x1021 when ``f`` is 1. There is no final inversion, and
``h[32 + i] = r[15 - i]``.

Header coding repeats the 48 bits over the HDR symbol's data tones and whitens
them. Data tone ``t`` carries the BPSK bit ``c[t] = h[t mod 48] xor b7(t mod 127)``.
The decoder adds the soft bits of each header bit's repeats, after undoing the
whitening, takes the sign and checks the CRC. At 80 MHz each bit is repeated
9 or 10 times.

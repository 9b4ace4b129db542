Receiver specification
======================

Aneto-OFDMRX receives one carrier of the signal in the air interface page
from four antennas and hands soft bits to an external LDPC decoder. It runs
on one 360 MHz clock. Samples land in a circular ingress buffer, the sync
units find the PPDU and its frequency offset, and a feeder cuts symbols out
of the buffer and pushes them through four SDF FFTs. From the FFT on, the
block is a chain of streaming pipelines that never stall inside a symbol.
Only the feeder (at a symbol boundary) and the symbol buffer reader (between
tones) ever wait, and the ingress buffer absorbs every wait.

The ports and registers are in the interface page, the signal in the air
interface page, and each unit's internals in the unit pages.

.. toctree::
   :maxdepth: 1

   air_interface
   interface
   accuracy
   units/index
   design_review
   verification
   known_issues

Operating limits
----------------

The design relies on these limits, and nothing is promised outside them.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Limit
   * - Carrier frequency offset
     - +-1.25 MHz (8 tones), see the wrap rule below
   * - Sampling frequency offset
     - +-20 ppm
   * - Input level
     - RMS per antenna between -30 and -6 dBFS
   * - Delay spread
     - CP less N/64 less the worst drift, per the table below
   * - PPDU gap
     - no minimum; a PPDU may start while the last one is still in the
       pipeline

Drift is the sampling offset times the longest PPDU (512 data symbols),
rounded up. The FFT window starts N/64 samples before the earliest path, so
drift towards later windows is absorbed by that backoff and drift towards
earlier windows comes out of the delay-spread allowance.

.. list-table:: Delay-spread limit in samples (drift in brackets)
   :header-rows: 1

   * - Data CP
     - 80 MHz
     - 160 MHz
     - 320 MHz
   * - 1/16
     - 18 (6)
     - 36 (12)
     - 73 (23)
   * - 1/8
     - 50 (6)
     - 100 (12)
     - 200 (24)
   * - 1/4
     - 113 (7)
     - 226 (14)
     - 453 (27)

At CFO near +-1.25 MHz the STF angle wraps, and the coarse estimate can come
out 2.5 MHz (exactly 16 tones) off. The fine estimate cannot see a whole
number of tones, so the channel estimator checks the first LTF copy for a
shift of -16, 0 or +16 tones. Every later symbol of the PPDU is read from the
symbol buffer with that bin offset. No NCO correction is needed, because
every window of a PPDU starts a multiple of N/16 samples after the first
one, and a 16-tone offset therefore turns each window's start by a whole
number of turns. The same mechanism covers a CFO up to 1.25 MHz plus the
fine range (78 kHz) beyond the limit.

Symbol tags
-----------

Every symbol leaves the feeder with a tag (``tag_t``) and every unit
downstream acts on the tag alone.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ppdu
     - 8
     - PPDU number, counting up from 0 after reset, one per acquired PPDU
   * - kind
     - 3
     - LTF1, LTF2, HDR, MLTF1 to MLTF4, DATA
   * - dsym
     - 9
     - data symbol index from 0 (0 for other kinds)
   * - last
     - 1
     - last symbol of the PPDU (the last DATA symbol)
   * - offset
     - 21
     - window start in samples after the LTF1 window start

Contexts
--------

Per-PPDU settings sit in a two-entry context table (``ctx_t``) indexed by the
low bit of the PPDU number, which also selects the PPDU's weight bank. An
entry is valid from the moment the feeder takes the PPDU until the framer
has had the PPDU's last beat accepted (its TLAST, or the end of an aborted
PPDU that put out no beat). A unit processes a symbol only while its entry is
valid, holds the symbol's PPDU number and is not aborted. Anything else is
dropped silently, which is how stale symbols of an aborted or finished PPDU
leave the pipeline.

A PPDU found by the sync units while both entries are in use waits in one
acquisition register in the sequencer (LTF index, CFO, RSSI). The feeder
takes it when its entry frees. The ingress buffer's overflow check covers
the waiting PPDU, so if the wait is long enough to lose its samples the
PPDU is counted as an overflow. This is a departure from the plan, in which
the waiting PPDU's data sat in its table entry and a third PPDU could
overwrite a live entry.

Symbol timing
-------------

The fine-timing unit reports ``T0``, the first sample of the first LTF copy
as seen on the channel. It correlates each antenna against a 64-sample
reference of the LTF symbol, finds the strongest peak and confirms it by the
second peak N samples later (the metric there must lie between 3/4 and 4/3
of the first). The reference is the first 64 LTF samples turned by the
coarse CFO and quantized to their quadrant, so the correlator stays
adders-only. When the coarse CFO is more than 7 tones from zero it may be 16
tones off, and the unturned sign pattern of the first N/32 samples is used
instead. ``T0`` is the earliest of the four samples before the peak whose
metric reaches 9/16 of it, or the peak itself. A path that arrives more than
four samples before the strongest one is therefore not followed, which is
listed as a known issue.

A window is placed N/64 samples before the
useful part of each field (see the air interface page), and it is never
slipped. The tag's offset is the window start minus ``T0 - N/64``.

The sequencer issues one descriptor per symbol in the order LTF1, LTF2, HDR,
MLTF1 to MLTF4, DATA 0 to DATA n_sym - 1. The MLTF4 descriptor waits for the
header verdict. This is a departure from the plan, which gated the first DATA
symbol: the MIMO weight pass runs while MLTF4 is read, and it needs the
stream count and the modulation from the header. The verdict is due about
7500 cycles after the HDR's last sample, while MLTF4 is not complete before
11520 cycles, so the gate costs nothing in normal operation.

FFT pacing
----------

An SDF core emits a symbol while the next one enters. At 512 and 1024 points
the feeder flushes a symbol with N dummy samples whenever the next window is
not already complete in the ingress buffer, so a symbol leaves within about N
cycles of its last sample. At 2048 points there is no time for this, so the
feeder flushes only when no symbol follows (the end of a PPDU, or an abort).

The SDF core puts out bin 0 of a symbol a few cycles after the symbol's
last sample goes in, and the rest of the symbol leaves as the next window or
a flush pushes it out. The feeder therefore holds the last sample of every
real window until the symbol buffer bank that the symbol will be written
into has been released. The next window or a flush then moves the rest out
with no further check, so a flush can never overwrite a bank that is still
being read. Symbols go to the two banks alternately, and only real (not
dummy) windows count.

Symbol buffer read order
------------------------

The symbol buffer reads a bank only when its symbol is completely written.

* LTF1 is read over tones ``-k_max - 16 .. k_max + 16`` in ascending order,
  DC tones included, so that the estimator can test the integer CFO.
* LTF2 and MLTF1 to MLTF4 are read over the occupied tones in ascending
  order, with the PPDU's integer CFO offset added to the bin. LTF2 waits for
  the estimator's integer CFO verdict.
* HDR and DATA are read pilots first, in ascending order, then data tones in
  ascending order, with the bin offset. The HDR read waits for the bank's
  header-pass flag and the first DATA read for the MIMO-pass flag.

The reader pauses between tones while the framer signals that its FIFOs are
near full. The pause threshold leaves room for every tone already between
the reader and the framer.

Flow control
------------

Backpressure from the LDPC decoder reaches only the symbol buffer reader.
The feeder holds before a window's last sample for the bank release, which
is a symbol boundary at the FFT output, and before MLTF4 for the header
verdict. Every other pipeline is valid-driven with no
stall input. The sample input never deasserts TREADY outside reset. When the
feeder falls so far behind that the ingress buffer would overwrite a sample
that the feeder, or a waiting PPDU, still needs, the ingress buffer flags an
overflow and the PPDU is aborted.

Aborts
------

.. list-table::
   :header-rows: 1

   * - Event
     - Detected by
     - Action
   * - False alarm
     - no confirmed LTF peak within the fine-timing window after a detection
     - count, rearm the packet detector
   * - Bad header
     - the decoder reports a CRC failure, or a field is out of range (n_ss
       above the number of active antennas, reserved modulation or CP, n_sym
       outside 1 to 512)
     - abort, report
   * - Header timeout
     - no response within ``HDR_TIMEOUT`` cycles of the request's last beat;
       a late response carries a stale PPDU number and is dropped
     - abort, report
   * - Overflow
     - ingress buffer
     - abort, terminate the LLR stream, report
   * - PPDU cut short
     - ingress power over one symbol below ``RSSI >> LOSS_SHIFT``
     - abort, terminate the LLR stream, report

An abort marks the context entry aborted. The sequencer stops issuing
descriptors for the PPDU, the feeder finishes the window in progress and
flushes, and every unit drops the PPDU's symbols by their tag. The framer
drops unsent beats, sends one abort beat with TLAST if a beat of the PPDU has
already left, and then frees the entry. A header request that has started is
always completed, padded with zero soft bits, and its response is dropped
by its PPDU number. The packet detector is rearmed at the abort, so the
receiver returns to search within a few cycles of the abort event whatever
the state of the LDPC decoder.

Packet detector arming
----------------------

The detector is armed while the enable bit is set, no carrier commit is
pending, the acquisition register is free and the live sample count has
passed the last sample of the newest acquired PPDU. Until that PPDU's header
is decoded, its last sample is unknown and the detector stays disarmed. An
abort or a false alarm of that PPDU arms it at once.

Carrier settings and enable
---------------------------

Bandwidth (and with it the FFT size) and the active-antenna mask are written
to shadow registers and copied to the live settings by a commit. A commit
waits until no PPDU is in flight or waiting, and the detector stays disarmed
while it is pending. The packet detector restarts its averages when the
live settings change. Clearing the enable bit stops arming, and the PPDU in
progress finishes normally.

Reset
-----

The block has one clock and one synchronous active-low reset, so it is a
single reset domain. While reset is asserted no input port accepts a
transfer (the sample and header-response ports hold their ready low and APB
holds PREADY low), every output valid is low and the interrupt is low. The
first cycle after reset accepts samples and APB transfers normally. An LLR
stream cut by a reset is not closed. The decoder sees the next PPDU's
first-symbol flag instead.

Estimation details
------------------

The channel estimate is smoothed across tones with weights 1/4, 1/2, 1/4,
and the end tones of each half band pass unsmoothed. The ramp coherence that
decides the bypass is measured on the first LTF copy. The pilot tracker takes
the residual slope of each symbol from its own pilots in two steps: the
products of neighbouring pilots give a coarse slope that cannot wrap within
the limits, and the products of pilots half the pilot grid apart refine it.
Its variance is within 1.5 dB of a magnitude-weighted least-squares fit over
the symbol's pilots.

Fixed-point conventions
-----------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Input sample
     - 12-bit two's complement I and Q
   * - Feed and FFT bins
     - 16-bit I and Q, scaling in the FFT unit page
   * - Equalized tone
     - 16-bit I and Q on a Q8 grid: an axis level ``2u - (2^a - 1)`` of the
       air interface (before the unit-power scaling) reads as that level
       times 256, so BPSK is +-256
   * - SINR and noise variance
     - mini-float: 12-bit mantissa, normalized, and 6-bit signed exponent,
       value ``man * 2^(exp - 11)``
   * - Soft bit
     - 8-bit two's complement, saturated to +-127
   * - CFO
     - NCO phase step per sample, 32 bits, 2^32 is one turn
   * - Angles
     - 16 bits, 2^16 is one turn

The demapper's soft bit is
``sat127(round(2^LLR_SHIFT / 16 * SINR * (min over s with b = 1 of |x - s|^2 - min over s with b = 0 of |x - s|^2)))``,
with ``x`` and ``s`` on the unit-power constellation and ``SINR`` the
tone's post-detection SINR for that stream. With the reset value of
``LLR_SHIFT`` (4) the output is the max-log soft bit itself.

The MMSE SINR of stream ``i`` is ``1 / (sigma^2 [P^-1]_ii) - 1`` with
``P = H^H H + sigma^2 I``. For the header pass, which is single-stream with no
regularization, it is ``|h|^2 / sigma^2``.

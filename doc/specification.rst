Receiver specification
======================

Aneto-OFDMRX receives one carrier of the signal in the air interface page
from four antennas and hands soft bits to an external LDPC decoder. It runs
on one 360 MHz clock. Samples land in a circular ingress buffer, the sync
units find the PPDU and its frequency offset, and a feeder cuts symbols out
of the buffer and pushes them through four two-path FFTs, two samples per
antenna per cycle. From the FFT on, the block is a chain of streaming
pipelines that never stall inside a symbol.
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
   testbench
   mutants
   known_issues

References
----------

Two public documents supply the heart of the detector and are cited by
title and section. *Design of Over Giga-bit Wireless LSI Systems* gives the
fully pipelined MMSE preprocessing (slides "MMSE Detection" to "Matrix
Inversion (2)"). *An FPGA 1Gbps Wireless Baseband MIMO Transceiver*, section
IV ("Design and Implementation of 4x4 MIMO OFDM Baseband Circuit"), gives the
sliding cross-correlation timing search with CORDIC magnitude and the pilot
phase and timing-drift correction with a running adder.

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
     - RMS per antenna between -30 and -6 dBFS, where 0 dBFS is a mean
       complex power of 2048^2 per antenna
   * - Delay spread
     - CP less N/64 less the worst drift, per the table below
   * - PPDU gap
     - none, a PPDU may start while the previous one is still in the
       pipeline

Drift is the sampling offset times the longest PPDU (512 data symbols),
rounded up. The FFT window starts N/64 samples before ``T0``, which fine
timing places on the earliest path within the errors that symbol timing
lists below. Drift towards later windows and a late ``T0`` share that
backoff, and drift towards earlier windows and an early ``T0`` come out of
the delay-spread allowance. The backoff leaves 1, 2 and 5 samples beyond the
worst drift at 80, 160 and 320 MHz for a late ``T0``, and the accuracy page
gives the budget and what a path outside it costs.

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
     - 4
     - 0 LTF1, 1 LTF2, 2 HDR, 3 to 6 MLTF1 to MLTF4, 7 DATA, 8 MID
   * - dsym
     - 9
     - data symbol index from 0; for MID the index of the data symbol that
       follows the midamble (``j M`` for midamble ``j``); 0 for other kinds
   * - mid
     - 2
     - index ``m`` of a MID symbol within its midamble, 0 for other kinds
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

Beside the context table the sequencer keeps the channel update settings
of each entry (``track_cfg_t``, on ``o_track``, indexed the same way). They
are the tracking register's value in the cycle in which fine timing
confirms the PPDU, taken together with its LTF index and CFO, and they
do not change while the entry is valid. A register write therefore
reaches only PPDUs confirmed after it.

A PPDU found by the sync units while both entries are in use waits in one
acquisition register in the sequencer (LTF index, CFO, RSSI, update
settings). The feeder takes it when its entry frees. The ingress buffer's overflow check covers
the waiting PPDU, so if the wait is long enough to lose its samples the
PPDU is counted as an overflow.

Symbol timing
-------------

The fine-timing unit reports ``T0``, the first sample of the first LTF copy
as seen on the channel. Each antenna is correlated against the first 256
samples of the LTF symbol, turned by the coarse CFO and quantized to their
quadrant, so the correlator stays adders-only. Each reference sample is
``+-1 +- j``, and the correlation of the 12-bit input samples against it is
divided by 4 (rounded down per part). The magnitudes of these correlations over
the active antennas add up to the timing metric ``m[s]``, labelled with the
first sample ``s`` of its correlation window. When the coarse CFO is more than 7 tones
from zero it may be 16 tones off, so a second metric is formed for the other
side of the wrap (the coarse CFO minus 16 tones if it is positive, plus 16
tones if it is negative), with each group of N/64 reference samples turned
by whole quarters.

The unit finds the strongest peak ``p`` in its search window (``FT_WINDOW``)
and confirms it by three tests. The second peak, N samples later, must lie
between 1/2 and 2 times the first (``2 m[p + N] >= m[p]`` and
``m[p + N] <= 2 m[p]``), the peak must carry the power that the STF had
(the level test below), and it must stand out of the metric's floor,
``q1[p] >= 2 F``. In the terms of the ``T0`` rule below, ``q1[s] = u1[s]^2``
is the square of the primary metric alone and ``F`` is its floor, formed
like ``Fm`` from ``q1``. A window without a confirmed peak is a false alarm.
The window starts at the detection. When the packet
detector's qualifying run ends at sample ``e`` and ``e + 3N/32`` lies within
the window, the window starts at ``e + 3N/32`` instead, and peaks before it
are not taken. The run ends about N/32 after the STF, so the search starts
about N/8 before ``T0``, behind the correlator sidelobes that the LTF guard
would otherwise present as a confirmed peak. The hypothesis with the larger
peak in the window is followed (the unturned one on a tie), ``m`` is its
metric from here on, and the reported CFO is resolved around it.

``T0`` is then placed by the energy of the metric around the peak, to put
the FFT window on the earliest path that carries a fair share of the
energy, even when a later path is stronger. The rule works on integers as
follows.

#. Second reference and lesser metric. A second reference holds the
   quadrants of the LTF samples N/8 to N/8 + 255, turned like the first one
   (tap ``j`` by ``j`` times the CFO of the hypothesis, and by the same
   quarter turns per group of N/64 taps on the other side of the wrap).
   Each antenna has a second correlator against it, and the magnitudes over
   the active antennas add up to ``m2`` for both hypotheses, of which the
   followed one is used. ``m2[s]`` is labelled like ``m[s]``, so its
   correlation window starts at sample ``s + N/8`` and it is complete N/8
   samples after ``m[s]``.
#. Scale. ``b`` is the bit length of ``m[p]`` and ``sh = max(0, b - 16)``.
   Every label gets ``u1[s] = min(floor(m[s] / 2^sh), 65535)``,
   ``u2[s] = min(floor(m2[s] / 2^sh), 65535)`` and
   ``q[s] = min(u1[s], u2[s])^2`` (32 bits).
#. Floor. ``Fm = floor(S / (N/2))``, where ``S`` is the sum of ``q[s]`` over
   the N/2 labels ``p + N/4`` to ``p + 3N/4 - 1``. That span holds only
   correlator sidelobes and noise as long as the channel is shorter than
   N/4.
#. Clip. ``c = max(2 Fm, floor(q[p] / 16))`` and ``r[s] = max(q[s] - c, 0)``.
#. Dense runs. ``M = N/64`` (8, 16 and 32 labels). For every label ``k``
   that the windows below cover, ``p - W + 1`` to ``p + N/16 + W - 1``,
   ``G[k]`` is the sum of ``r[j + N]`` over the M labels
   ``j = k - M/2 .. k + M/2 - 1``. The label keeps ``r'[k] = r[k + N]``
   where ``32 G[k] >= D(A) M Fm``, and ``r'[k] = 0`` otherwise. The share
   ``D(A)`` is 16, 8, 5 and 3 for ``A`` = 1, 2, 3 and 4 active antennas
   (the ``A`` of the level test).
#. Window energy. ``W`` is 114, 227 and 454 labels at 80, 160 and 320 MHz,
   the delay-spread limit of CP 1/4 plus one. For each start ``s`` from
   ``p - W + 1`` to ``p + N/16``, ``E[s]`` is the sum of ``r'[k]`` over
   ``k = s .. s + W - 1``. The runs and the windows are taken on the second
   LTF copy, which repeats the metric of the first one N samples later.
#. Choice. ``Emax`` is the largest ``E[s]``, and ``T0`` is the latest start
   ``s`` with ``32 E[s] >= 31 Emax`` at 80 and 160 MHz, and with
   ``16 E[s] >= 15 Emax`` at 320 MHz. If every ``E[s]`` is zero this is
   ``p``.

The data CP is not known when fine timing decides, so the window holds the
longest channel that any CP allows, and every path of a channel within the
limits lies within ``W - 1`` labels of the peak. Starts run up to N/16 after
the peak for a peak on a correlator sidelobe ahead of the channel. A window
that wide also sees every sidelobe that clears the clip in the
``2W + N/16 - 1`` labels from ``p - W + 1`` on, and those of the primary
reference alone are strong. On a clean single path its largest sidelobe
more than 2 labels from the peak reaches -16.1, -12.7 and -10.8 dB of the
peak at 80, 160 and 320 MHz (286 labels ahead of it at 320 MHz). The second reference is a different stretch of the LTF, so
its sidelobes lie at other lags, and the lesser of the two keeps those of
the pair at -17.2, -17.5 and -13.5 dB, and ahead of the peak at -20.1, -17.5
and -14.8 dB (``make study-sync_t0``). The clip at 1/16 of the peak
(-12.0 dB) removes them on a clean path at every bandwidth. It also removes
the lesser metric's sidelobes around a cluster of a few taps, which add up
over the taps and reach -13.5 dB of the peak, so that a lower clip would
let them pull ``T0`` ahead of a compact channel. The price is that a path
whose ``q`` lies below 1/16 of the peak's is never followed, however early
it arrives.

Ahead of a channel shorter than the window, the early starts cover up to
``W - 1`` labels of sidelobes and noise, and now and then one of these
labels clears the clip by a little. Each holds little energy, but
together they can hold more than the share of ``Emax`` that the choice
leaves out, and the latest start that keeps the rest then lies ahead of the
channel. ``T0`` is pulled early and the last paths run past the CP. Such a
label stands alone, while a path of a dense channel has neighbours that
clear the clip as well. The dense runs therefore drop a label unless the
clipped squares of the M labels around it add up to ``D(A)/32`` of a floor
per label. A path that clears the clip by ``D(A) M Fm / 32`` counts on its
own, which is 3/4, 3/2 and 3 floors at 80, 160 and 320 MHz on four
antennas, and 4, 8 and 16 floors on one.

The share grows as fewer antennas are active. The metric then sums fewer
magnitudes, so its noise and sidelobes spread wider, and short runs of them
clear the clip together. Those runs pass a share of 3/32, and on equal taps
at the CP 1/16 limit they would pull ``T0`` early in most receptions on one
antenna at 160 MHz and on one or two antennas at 320 MHz. The larger share
also drops weak paths of a dense channel on one or two antennas, where
single taps fade deeper, so ``T0`` sits later on the longest channels there
(see the errors below).

The choice depends on the bandwidth because the sidelobes do. At 80 and
160 MHz those of the lesser metric stay more than 5 dB below the clip on a
clean path, so the choice can take 31/32 of ``Emax``, and ``T0`` then stays
on a faded first path that holds 1/32 of the window's clipped energy. At
320 MHz the largest come within 1.5 dB of the clip, and the choice keeps
15/16 there. Note that a path's clipped square is its square less ``c``,
which is at least 1/16 of the peak's, so a weak path holds a smaller share
of the clipped energy than of the power.

The rule allows these errors, and ``make study-sync_t0`` measures them by
playing the golden model at every bandwidth, with 1, 2 and 4 active
antennas, at 10 and 35 dB per tone, on 20 PPDUs per case, which gives 40
receptions per channel, bandwidth and antenna count. A leak of -32.4 dB
into a data symbol costs 1 dB of EVM at 35 dB, and the accuracy page (FFT
window placement) gives the leak of each error and the study's table.

* A path whose ``q`` stays below the clip (1/16 of the peak's ``q`` or
  twice the floor), or that the dense runs drop, does not count, and the
  paths ahead of ``T0`` may together hold up to 1/32 of the window's kept
  energy (1/16 at 320 MHz), so ``T0`` can sit after weak early paths. A
  path that falls between two samples spreads over two labels, so ``T0``
  can also sit a sample or two before the earliest path. On four taps of
  1 dB decay ``T0`` lay on the first path or up to 2 samples after it in
  all 360 receptions, and every path of every reception stayed inside the
  window.
* On a sparse channel a faded first path can fall below the clip or hold
  less than the share that the choice leaves out. On the accuracy page's
  three paths, and on a third of the power at 0 with the rest at the CP 1/4
  limit, ``T0`` skipped the first path and sat on a later one (40 to 453
  samples late) in up to 5 of 40 receptions per channel and bandwidth on
  four antennas, and in 9 to 16 of 40 on one antenna. The skipped first
  path held at most 0.13 of the power at 80 and 160 MHz, but up to 0.28 at
  320 MHz, where such a reception leaked -9.4 dB.
* On equal taps at the CP 1/16 and CP 1/8 limits ``T0`` lay 0 to 8 samples
  after the first path at 80 MHz, and every path of every reception stayed
  inside the window. With four antennas it lay 0 to 10 samples after the
  first path at 160 MHz, and at 320 MHz between 31 samples before and 56
  after, apart from one reception 116 samples early. One reception in 40
  per CP leaked more than -32.4 dB at 320 MHz. With one or two antennas
  runs of noise and sidelobes still pull ``T0`` early, at 160 MHz in up to
  2 of 40 receptions per CP and antenna count and by up to 158 samples,
  and at 320 MHz in 6 to 8 of 40 and by up to 304 samples. There 0 to 2 of
  40 receptions leaked more than -32.4 dB at 160 MHz and 4 to 11 at
  320 MHz, the worst -6.0 dB. On one antenna at the CP 1/8 limit at
  320 MHz ``T0`` also sat up to 149 samples late.
* On equal taps at the CP 1/4 limit ``T0`` lies after the first path by a
  median of 3 to 6, 6.5 to 14.5 and 23.5 to 44.5 samples at 80, 160 and
  320 MHz (at most 33, 103 and 261), more than the backoff leaves for a
  late ``T0``. Each tap ahead of it holds 1/W of the power, so most such
  receptions stay within -32.4 dB. With four antennas none leaked more at
  80 and 160 MHz and 10 of 40 at 320 MHz, the worst -24.5 dB. On one
  antenna 3, 9 and 15 of 40 leaked more at 80, 160 and 320 MHz, and on two
  antennas 0, 1 and 15, the worst -12.6 dB. At 320 MHz ``T0`` also sat up
  to 131 samples early.

The verdict leaves fine timing after the second metric of the rule's last
label ``p + N + N/16 + W + M/2 - 2`` has been seen and the search window has
ended. That metric is complete at the sample
``p + N + 3N/16 + W + M/2 + 253``, which lies 467, 680 and 1107 samples
after ``p + N`` at 80, 160 and 320 MHz, and 212, 425 and 852 samples
(2.7 us at every bandwidth) after the metric of the confirmation's label
``p + N``. With the recommended ``FT_WINDOW`` of 77 the window always ends
first, because it ends at most ``77N/64`` labels after ``p``, less than the
``19N/16 + W + M/2 - 2`` labels after ``p`` at which that second metric
arrives. The sync unit page gives the cycles from there to the verdict.

The level test compares the peak with the detector's power sum ``P`` on
the detecting sample, the sum of ``|x|^2`` over the last N/16 samples and
the ``A`` active antennas (``o_det_power`` of the packet detector). In the
terms of the ``T0`` rule above the peak passes when

``q1[p] * 2^(2 sh) * N >= 512 * A * P``

so the test asks for about ``m[p]^2 >= A * 32 P / (N/16)``. A signal
without structure gives each antenna's correlation a mean square of 32 times
the antenna's mean sample power (256 products of magnitude squared 2, over
16), so ``32 P / (N/16)`` is the mean square of the correlations summed over
the antennas, and such a signal at the STF's power leaves ``m^2`` at about
pi/4 of the right-hand side. The LTF arrives on chain 0 at the STF's power,
and its peak adds the path that lines up with the reference to that, so it
passes on every channel. A lone STF, one whose LTF never comes, is followed
by the noise floor, and the search then finds only the metric of noise, far
below the test. The test looks at the peak alone and needs no floor, so a
channel of many equal paths, whose peak holds a small share of the energy,
passes it as well as a short one. The ratio band is wide for the same
reason: on such a channel at low SNR the peak is the largest of many labels
of about the same size and sits high on its noise, while the label N later
does not. The floor test rejects a flat metric, such as that of a strong
continuous tone, whose peak stands barely above its mean. The metric of the
LTF on a channel within the limits keeps its peak well above ``2 F``, even
on four antennas, which average each other out. All three tests are settled
before the label ``p + N`` arrives (``F`` is complete N/4 labels before it),
so the verdict keeps the timing given above.

``make study-sync_confirm`` plays the rule in the golden model (a report,
not a test). It sends PPDUs through equal Rayleigh taps at the delay-spread
limit of each CP, at every bandwidth, with one to four active antennas and
a per-tone SNR of 3 to 30 dB, about 85,000 detections in all. From 10 dB on
every detected PPDU was confirmed. Below that the ratio band loses some,
at most 14 % of those detected at 3 dB on one antenna, and the table gives
the lowest SNR from which none was lost. No LTF peak within the channel
failed the level test or the floor test. The smallest level margin was 2.2
(a dead antenna at 3 dB) and the smallest ``q1[p] / F`` 2.9 (the CFO wrap
at 160 MHz, 3 dB).

.. list-table:: Lowest SNR (dB) from which every detected PPDU on equal
   taps at the delay-spread limit was confirmed
   :header-rows: 1

   * - Active antennas
     - 80 MHz, CP 1/16, 1/8, 1/4
     - 160 MHz, CP 1/16, 1/8, 1/4
     - 320 MHz, CP 1/16, 1/8, 1/4
   * - 1 and 2
     - 3, 6, 10
     - 3, 6, 10
     - 6, 10, 10
   * - 3
     - 3, 3, 6
     - 3, 6, 6
     - 6, 6, 6
   * - 4
     - 3, 3, 6
     - 3, 6, 6
     - 3, 3, 6

The same study gives the cases that the rule rejects. None of 105 lone
STFs at -28 to -16 dBFS, with four antennas and noise of 0.5 LSB rms
behind them, was confirmed, and their level margin was at most 1.3e-4. With
the STF 10 dB or more above the noise none was confirmed on one or on four
antennas. A tone 20 or 30 dB above the noise was never confirmed at tones
5, 37 and 100.5 of any bandwidth. The packet detector made no detection in
2 x 16.8 million samples of white noise at -40 dBFS, above its power floor,
so fine timing meets noise alone only behind an STF. What the rule still
confirms (a lone STF in strong noise, a weak tone, an STF followed by
another signal at its power) is on the known issues page.

A window is placed N/64 samples before the useful part of each field (see
the air interface page), and it is never slipped. The tag's offset is the
window start minus ``T0 - N/64``.

The sequencer issues one descriptor per symbol in the order LTF1, LTF2, HDR,
MLTF1 to MLTF4, DATA 0 to DATA n_sym - 1, with the ``n_mid`` MID symbols of
each midamble between the data symbols they follow and precede (section
Midambles). The MLTF4 descriptor waits for the
header verdict, because the MIMO weight pass runs while MLTF4 is read and
needs the stream count and the modulation from the header. At 2048 points
the header pass ends about 1340 cycles after the HDR's last sample, so the
HDR read waits at its gate, and the header request's last beat leaves about
3700 cycles after that sample when the decoder is ready (3536 by
``make test-top_targets_320``), and the MLTF4 feed cannot start before the
window's sample N/2 arrives, 4.5 N samples (10,368 cycles at every size)
after the HDR's last sample. A verdict within about 6650 cycles of the
request's last beat therefore costs nothing, and the reset value of
``HDR_TIMEOUT`` (1440 cycles) leaves a wide margin.

Midambles
---------

A PPDU with a midamble period ``M`` (header bits 18:17) carries ``n_mid``
MID symbols after every ``M`` data symbols while data follows (air interface
page). The receiver recomputes ``H`` and the weights from each midamble and
uses them from the next data symbol on.

* The sequencer counts the midambles into each data symbol's position and
  into the PPDU's last sample, which rearms the packet detector. It issues
  the MID descriptors between the data symbols (``kind`` 8, ``dsym = j M``,
  ``mid = m``), and counts each midamble in ``CNT_MIDAMBLE`` and in the
  report's ``mid_count`` when the feeder takes its last MID descriptor while
  the PPDU is live (not aborted).
  The header check rejects a PPDU whose data and midamble samples exceed
  ``512 (N + C)``, because the drift budget of the operating limits assumes
  no more than that span after the LTF. With midambles the span from ``T0``
  to the last window is longer than 512 data symbols at the PPDU's CP by
  the header and training only, which the drift figures already include.
* The feeder cuts a MID window like an MLTF window, N/64 samples before the
  useful part, with CP 1/4.
* The symbol buffer reads a MID symbol as training, ascending pairs of
  occupied tones with the bin offset, like MLTF. The first data symbol after
  midamble ``j`` (``dsym = j M``) waits at the read gate until the bank's
  midamble count ``mid_done`` has reached ``j``, as data symbol 0 waits for
  the MIMO pass.
* The estimator runs a midamble pass like the MIMO pass. Each MID symbol is
  derotated by the phase and slope predicted for its own offset,
  despread over the ``n_mid`` symbols with the first ``n_mid`` columns of
  ``A`` and a scale of ``1/n_mid``, ramp-corrected and smoothed as measured
  on the LTF, and regularized with the LTF's noise variance. The pass runs
  while the last MID symbol is read and sends ``H`` (``pass`` 2, MID)
  through both MMSE lanes.
* The weight former writes the midamble pass into the PPDU's own bank, in
  place, and the weight store counts the pass in ``mid_done`` of that bank
  when both lanes have written their last tone. This is safe because the
  reader is sequential: the data symbol before the midamble has been read
  completely before the MID reads begin, and the data symbol after it waits
  for the count. An assertion checks that a midamble write never meets a
  data read of the same bank.
* The H store keeps ``H`` of every occupied tone of the current PPDU, in
  even-tone and odd-tone halves of 960 words, each word the 16 complex
  entries of a tone. The MIMO pass and every midamble pass write it, two
  tones per cycle. The decision-directed update reads it and writes it back.
* The pilot tracker measures each data symbol against the weights that the
  detector used, so a phase error in the midamble's prediction goes into the
  new ``H`` and the tracker follows it. The SNR of the report stays that of
  the MIMO pass.

The midamble's weights are ready within one data symbol period of its last
sample, as the MIMO pass's weights are after MLTF4.

FFT pacing
----------

Each antenna's FFT takes two samples per cycle, ``x[n]`` and ``x[n + N/2]``
of the window, for ``n = 0 .. N/2 - 1``. A radix-2 butterfly and the twiddle
``W_N^n`` on the difference split the window into two sequences of N/2
points, and two SDF cores of N/2 points transform them. The first core
gives the even bins and the second the odd bins, so bins ``2k`` and
``2k + 1`` leave together, with ``k`` in bit-reversed order.

The feeder reads the ingress buffer, so the first half of a window is
already there when its second half arrives. A window's feed starts when its
sample N/2 has been written, every pair waits for its second sample, and
the feed ends a few cycles after the window's last sample arrives. The SDF
cores put a window out while the next N/2 pairs go in. These are N/2 flush
pairs of zero input, or the next window when that window is already
complete in the buffer (the catch-up after sync, a header hold or
backpressure), which then goes in at one pair per cycle. A window therefore
leaves the FFT within N/2 cycles plus the FFT's pipeline of its last
sample. The next window's feed cannot start before its own sample N/2
arrives, at least ``N/16 + N/2`` samples later (1296 cycles at 2048 points
against a 1024-cycle flush), so the flush never delays a symbol.

Every window is written into the symbol buffer while it is flushed or
pushed out, so the bank it goes to must already be free when its feed
starts. Symbols go to the two banks alternately (only real windows count)
and the feeder keeps one credit per bank. It starts the feed of symbol
``k`` only when the credit of bank ``k mod 2`` is set, that is when the
reader of symbol ``k - 2`` has released that bank, and the start clears
the credit. Both credits are set by reset. At 2048 points and CP 1/16 the
release comes about 540 cycles before the sample N/2 of symbol ``k``
arrives, so with the decoder always ready the rule costs nothing.

Symbol buffer read order
------------------------

The symbol buffer reads a bank only when its symbol is completely written.
Each bank is split into an even-bin half and an odd-bin half, so the FFT
writes both bins of a pair in one cycle and the reader can take two
adjacent tones in one cycle. Training symbols are read as ascending pairs of
adjacent tones, one pair per cycle. An ascending pair on the negative side
starts on an odd bin, which the halves' own addresses allow. HDR and DATA
symbols are read one tone per cycle.

* LTF1 is read over tones ``-k_max - 16 .. k_max + 17`` in ascending order,
  DC tones included, so that the estimator can test the integer CFO. The
  top tone only completes the last pair and is not used.
* LTF2 and MLTF1 to MLTF4 are read over the occupied tones in ascending
  pairs (``-k_max, -k_max + 1`` up to ``-3, -2``, then ``2, 3`` up to
  ``k_max - 1, k_max``), with the PPDU's integer CFO offset added to the
  bin. The offset is a multiple of 16 bins, so a pair keeps one even and
  one odd bin. LTF2 waits for the estimator's integer CFO verdict.
* HDR and DATA are read pilots first, in ascending order, then data tones in
  ascending order, with the bin offset. The HDR read waits for the bank's
  header-pass flag and the first DATA read for the MIMO-pass flag.

The reader pauses between tones while the framer signals that its FIFOs are
near full. The pause threshold leaves room for every tone already between
the reader and the framer.

With the decision-directed channel update on for a PPDU (its ``enable``,
taken per context entry when a read starts), a DATA symbol is read as a
pilot phase and then a data pass, under the rules below. HDR and training
reads, and every read with the update off, are unchanged.

* The pilot phase is as above. The data pass then covers every occupied
  tone in ascending order, pilots included, and its pilots carry the pilot
  flag and index again. It starts at ``-k_max``, which is never a pilot.
* Tone ``k`` is issued only in a cycle whose parity equals ``k mod 2``.
  The parity is a free-running cycle bit that is 0 in the first cycle after
  reset. Two tones of one parity in a row (the last pilot and ``-k_max``,
  and ``-2`` and ``2``) are separated by a bubble, and the pilots, all odd,
  take one per two cycles. At 2048 points a DATA read then takes 2049
  cycles without holds.
* Tone ``k`` of data symbol ``d`` is held until the refresh write pointer
  has passed tone ``k`` of data symbol ``d - 1``: the pointer is valid,
  has the PPDU's number, and has ``dsym > d - 1``, or ``dsym = d - 1`` and
  ``tone >= k``. The pointer is registered, so the tone can go in the cycle
  after the pointer first shows it. DATA 0 and the first data symbol after
  a midamble are not held, because no update is made from the last data
  symbol before a midamble.
* A training read (LTF1 to MLTF4, or MID) starts only while no refresh tone
  is in the updater or the MMSE lanes (``i_refresh_busy`` low) and no
  data-pass tone is in the reader's own two output stages.

The reader counts the cycles in which its next tone is held by the pointer
compare, while the read runs and is neither paused nor dropped. The count
wraps at 32 bits, only reset clears it, and it is meant for the statistics.

Flow control
------------

Backpressure from the LDPC decoder reaches only the symbol buffer reader.
The feeder holds before a window's feed for its bank credit, and before
MLTF4 for the header verdict. Every other pipeline is valid-driven with no
stall input. The sample input deasserts TREADY only in reset and in the
first cycle after it. The
ingress buffer holds 4096 samples. It flags an overflow when the oldest
sample that the feeder still needs, the first sample of a waiting PPDU, or
the first sample of an MLTF4 window held at the header gate lies 4080
samples behind the newest accepted sample, and that PPDU is aborted. The 16 samples of margin cover the check's own latency and the
reads in flight, so no sample is overwritten before the abort.

Aborts
------

.. list-table::
   :header-rows: 1

   * - Event
     - Detected by
     - Action
     - Detector armed again (cycles)
   * - False alarm
     - no confirmed LTF peak within the fine-timing window after a detection
     - count, rearm the packet detector
     - 2 after the fine-timing verdict
   * - Bad header
     - the decoder reports a CRC failure, or a field is out of range (n_ss
       above the number of active antennas, reserved modulation or CP, n_sym
       outside 1 to 512, or data and midamble samples beyond
       ``512 (N + C)``, air interface page)
     - abort, report
     - 4 after the response is accepted
   * - Header timeout
     - no response within ``HDR_TIMEOUT`` cycles of the request's last beat
       (a late response carries a stale PPDU number and is dropped)
     - abort, report
     - ``HDR_TIMEOUT + 4`` after the request's last beat is accepted
   * - Overflow
     - the ingress buffer, see flow control
     - abort, terminate the LLR stream, report
     - 5 after the lag first reaches 4080 samples
   * - PPDU cut short
     - ingress power over a window of N samples below ``RSSI >> LOSS_SHIFT``,
       for a window that has at most N/4 samples in MLTF or MID symbols and
       ends at or before the PPDU's last sample (see PPDU cut short)
     - abort, terminate the LLR stream, report
     - 11 after the last sample of the first such window below the limit

An abort marks the context entry aborted. The sequencer stops issuing
descriptors for the PPDU, the feeder finishes the window in progress and
flushes, and every unit drops the PPDU's symbols by their tag. The framer
drops unsent beats, sends one abort beat with TLAST if a beat of the PPDU has
already left, and then frees the entry. A header request that has started is
always completed, padded with zero soft bits, and its response is dropped
by its PPDU number.

The last column gives the cycle in which the packet detector is armed again,
counted from the event, when the aborted PPDU is the newest one acquired,
``ENABLE`` is set and no commit is pending. Inside the sequencer every abort
takes three cycles from its event pulse to the arm (queue, serve, arm), and
a bad header one more for the decode of the response. The ingress buffer
adds two cycles to an overflow and eight to a signal loss. The sequencer
serves one event per cycle, so each event that is queued ahead (a PPDU end
or another abort, at most five) adds one cycle. None of this depends on the
LDPC decoder, so a stalled decoder never delays the return to search. If a
newer PPDU has already been acquired, the detector stays disarmed under the
arming rule below until that PPDU's last sample has arrived.

PPDU cut short
--------------

The ingress buffer measures the input power over a running window of N
samples that moves in sub-blocks of N/8 (ingress page), and compares each
window with ``RSSI >> LOSS_SHIFT``, the preamble's power as chain 0 sends
it. A window below that limit aborts the newest PPDU unless more than N/4
of its samples lie in MLTF or MID symbols (CP included), or it ends after
the PPDU's last sample. The MLTF symbols lie from ``T0 + 13N/4`` to
``T0 + 33N/4 - 1``, and the sequencer places the midambles and the last
sample once the header is decoded, which happens during the MLTF symbols.

The training symbols need the allowance because each sends
``sum_i A[i][m] h_i L``, which cancels on correlated channel columns and is
zero on equal ones. Every other field reaches each receive antenna at the
preamble's power or more, because every transmit chain sends the same mean
power and chain 0 alone sends the preamble. A judged window therefore holds
at least 3/4 of the RSSI whatever the training symbols cancel to, which is
above the limit for every ``LOSS_SHIFT`` of 1 or more. At ``LOSS_SHIFT`` 0
the limit is the RSSI itself. A judged window of a whole PPDU can then fall
below it, through cancelled training in it or through the spread of
one-stream data power around its mean, so that setting can abort PPDUs
that are whole. The channel's delay spread carries a training symbol's low
power at most C samples into the next symbol, which still leaves a judged
window at least half the RSSI.

The windows are judged up to the last one that ends at or before the
PPDU's last sample. That window ends ``d < N/8`` samples before the last
sample, so it starts ``d - C`` samples before the last data symbol when d
exceeds C. Only at CP 1/16 can it reach into a midamble (or into MLTF4
when ``n_sym`` is 1), by at most N/16 - 1 samples, so the last window is
always judged. A cut of K samples at the end of a PPDU received at the
RSSI's power leaves ``N - K + d`` signal samples in that window (noise
neglected). The shortest cut that is caught at every alignment of the
sub-blocks is therefore ``K = (9/8 - 2^-LOSS_SHIFT) N``, which is N
samples at the reset value 3, so a PPDU that loses its last data symbol
is caught at every CP, with no exception. A PPDU received at p times the
RSSI, as with several streams, is caught at every alignment when
``K >= (9/8 - 2^-LOSS_SHIFT / p) N``. At the reset value that still lies
within the last data symbol at CP 1/8 and 1/4 for any p, and at CP 1/16
for p up to 2.

The verdict on the last window leaves the ingress eight cycles after the
PPDU's last sample, and the abort is served at most six cycles later,
before the last beat of the PPDU can leave (control page, Signal loss).

Packet detector arming
----------------------

The detector is armed while the enable bit is set, no carrier commit is
pending, the acquisition register is free and the live sample count has
passed the last sample of the newest acquired PPDU. Only samples judged
while the detector is armed count towards the plateau. A run that has not
yet reported a detection starts again from zero at every disarm, so an arm
in the middle of an STF waits for a full plateau after it, and an arm near
the end of an STF detects nothing. The same holds for every rearm, after a
false alarm, an abort, the end of a PPDU or a commit. Until that PPDU's header
is decoded, its last sample is unknown and the detector stays disarmed. An
abort or a false alarm of that PPDU arms it within the cycle counts of the
abort table. No detection is armed while fine timing is still confirming
one.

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
single reset domain. The reset is sampled at the clock edge, and the logic
is in reset from the first edge that samples ``i_rst_n`` low until the first
edge that samples it high. During that time no input port accepts a transfer
(the sample and header-response ports hold their ready low and APB holds
PREADY low), every output valid is low and the interrupt is low. The readies
come from flops, so they rise one cycle after reset ends, and the second
cycle after reset accepts samples, header responses and APB access phases
normally. The interface page gives the cycle-by-cycle rule. An LLR stream
cut by a reset is not closed. The decoder sees the next PPDU's first-symbol
flag instead.

Channel estimation
------------------

The channel estimator sees the six training symbols of a PPDU once each, in
the order that the symbol buffer reads them, two adjacent tones per cycle.
It hands the even tone of each pair to MMSE lane 0 and the odd tone to lane
1. The two lanes are the same weight pipeline (Gram matrix and
regularization, Hermitian inverter, weight former) at one tone per cycle
each, and each bank of the weight store has an even-tone and an odd-tone
half, so both lanes write in every cycle. A bank's pass flag rises when
both lanes have written the pass's last tone. The estimator works in these
steps.

1. **Integer CFO check.** LTF1 is read over ``-k_max - 16 .. k_max + 16``.
   The adjacent-tone products ``sum_a Y1[k] Y1*[k+1]`` are correlated with
   ``L[k] L[k+1]`` at shifts of -16, 0 and +16 tones. The largest
   ``|re| + |im|`` wins and a tie goes to 0. The winner sets the bin offset
   of every later symbol of the PPDU.
2. **Delay ramp.** The winning correlation is ``sum H[k] H*[k+1]``. Its
   negated angle is the delay ramp per tone, and its magnitude over the
   energy of the same tones is the ramp coherence ``rho``.
3. **Residual CFO and slope.** With ``Z[k] = sum_a Y2[k] Y1*[k]`` over the
   two LTF copies, the angle of ``sum Z[k] Z[-k]`` over the upper half band
   is twice the common phase between the copies, and the angle of
   ``sum Z[k] Z*[k - D]`` with ``D = k_max + 2`` is ``D`` times the slope
   between them. Divided by N they give the residual CFO and the
   sampling-offset slope per sample.
4. **Header pass.** The LTF average ``H = (Y1 + Y2) L / 2`` per antenna,
   with the ramp removed and smoothed, goes to the weight pipeline as a
   single-stream pass while LTF2 is read. Its noise variance is the
   ``sigma^2`` of step 6, so the pass's last tone, which carries it, waits
   for the noise pass.
5. **Smoothing.** ``H`` is smoothed over three tones with weights 1/4, 1/2,
   1/4 after the ramp has been removed, and the ramp is not put back. The
   end tones of each half band (``-k_max``, ``-2``, ``2``, ``k_max``) pass
   unsmoothed. Smoothing is bypassed for the whole PPDU when
   ``CTRL.SMOOTH_OFF`` is set or when ``1 - rho`` exceeds
   ``SMOOTH_THRESH / 2^16``.
6. **Noise variance.** After LTF2, LTF2 is turned back by the measured
   common phase and slope, and ``|Y1 - Y2|^2`` is summed over the active
   antennas and the occupied tones. Divided by ``2 n_act n_occ`` it is the
   ``sigma^2`` of both weight passes.
7. **MLTF derotation and despreading.** Each MLTF tone of the window at tag
   offset ``t`` is turned back by the phase predicted for that window,
   ``omega (t - N/2) + (eps (t - N/2) + ramp) k``, and multiplied by
   ``L[k]``. The four symbols are despread with the Hadamard matrix of the
   air interface page, the columns at and above ``n_ss`` are zeroed and the
   result is smoothed as in step 5.
8. **MIMO pass.** The despread ``H`` and ``sigma^2`` go to the weight
   pipeline while MLTF4 is read. It forms ``P = H^H H + sigma^2 I`` per tone,
   inverts it and writes the unbiased MMSE weights and the SINR of each
   stream into the PPDU's weight bank.
9. **Prior.** At the end of LTF2 the tracker gets the prior. Both passes
   refer ``H`` to the midpoint of the two LTF copies (window offset N/2)
   with the ramp removed, so an equalized tone ``k`` of the window at offset
   ``t`` has the phase ``phase0 + omega t + (ramp + eps t) k``. The fields
   and their units are on the estimator page.

The symbol buffer holds LTF2 until the integer CFO verdict, the HDR read
until the header pass has written its bank and the first DATA read until
the MIMO pass has, which is the weight-pass interlock of the read order
above.

Pilot tracking
--------------

The pilot tracker removes the prior, then takes the residual common phase
and slope of each HDR and DATA symbol from its own pilots and applies them
to the same symbol's data tones. The active streams are stream 0 for HDR
and streams ``0 .. n_ss - 1`` for DATA. For pilot ``p`` (tone ``k_p``,
``P`` pilots, ``h = P/2``) let ``x[s][p]`` be the equalized pilot of stream
``s``, ``c[s][p]`` its known value from the air interface page and
``g[s][p]`` its SINR from the weight bank (the value the demapper gets).
The estimate of a symbol with offset ``t`` is, in this order:

1. **Stream weights.** Each stream's pilot is weighted by its own SINR,
   ``w[s][p] = g[s][p]``, because the noise variance of an unbiased MMSE
   output is ``1 / SINR``. The weights are absolute, not relative within a
   pilot, so a pilot on which every stream has faded counts less in the
   steps below than a strong one. Only the ratios of the weights matter,
   because every later step takes an angle.
2. **Combining.** ``z[p] = sum_s w[s][p] c[s][p] x[s][p]`` over the active
   streams, derotated by the prior,
   ``z'[p] = z[p] exp(-j 2 pi prior(k_p))`` with
   ``prior(k) = phase0 + omega t + (ramp + eps t) k`` in turns (step 9 of
   the channel estimator).
3. **Coarse slope.** ``a = arg(sum z'[p] z'*[p - 1]) / 30`` radians per
   tone, over ``p = 1 .. P - 1`` without ``p = h`` (the pair across DC).
4. **Fine slope.** With the lag ``D = 30 h + 4`` tones (244, 484 and 964),
   ``b = arg(sum z'[p + h] z'*[p])`` over ``p = 0 .. h - 1``, and the slope
   is ``m = a + wrap(b - D a) / D``, where ``wrap`` brings an angle into
   ``[-pi, pi)``.
5. **Common phase.** ``phi = arg(sum z'[p] exp(-j m k_p))`` over every
   pilot.
6. **Correction.** Every active stream of data tone ``k`` is multiplied by
   ``exp(-j (2 pi prior(k) + phi + m k))``. The pilots are not passed on
   to the demapper. With the channel update on, the pilots of the data pass
   are corrected like data tones, with the same latency, and go to the
   updater only, which also gets every data tone of a DATA symbol with the
   angle applied to it.

The design takes the angles with 14-iteration CORDICs (16-bit results) and
keeps phases to ``2^-40`` of a turn. It refers the weights of a symbol to one
exponent ``E``, the largest ``floor(log2 g[s][p])`` (the mini-float's
exponent) over the symbol's pilots and active streams with a nonzero SINR,
so the strongest stream of the strongest pilot has a weight in ``[1, 2)``.
It weights in two steps. With ``E[p]`` the largest exponent of pilot ``p``,
each stream is first multiplied by ``g[s][p] 2^-E[p]`` and rounded down to
the Q8 grid, and the signed streams are added. That sum is then multiplied
by ``2^-(E - E[p])`` and rounded half up on each axis. A stream more than
15 octaves below ``E[p]``, a pilot more than 15 octaves below ``E`` and a
pilot whose active streams all have zero SINR count as 0.

Decision-directed channel update
--------------------------------

With the update on, every data symbol refines ``H`` on every occupied tone
from its own decisions. The new ``H`` of tone ``k`` goes back into the H
store and through the MMSE lane of ``k``'s parity into the PPDU's weight
bank, so data symbol ``d + 1`` is detected with weights that include the
update from symbol ``d`` on every tone. The update is set per PPDU by
``track_cfg_t`` (``enable`` and the step exponent ``mu``, 2 to 15), which
is latched when fine timing confirms the PPDU (section Contexts). The
tracking register resets to ``enable`` 0 and ``mu`` 4, and a write of
``mu`` 0 or 1 stores 2. The update is an LMS step, which is stable in the
mean square only for a step below ``2 / |x|^2``, and ``|x|^2`` reaches 4
for four unit-power streams, so ``mu`` must be at least 2. With ``enable``
clear the updater takes no tone of the PPDU, and the block behaves exactly
as without the update.

The updater (``ane_chan_update``) takes the data pass of each data symbol
behind the pilot tracker, one tone per cycle in ascending tone order, pilot
tones included, each with the phase that the tracker applied to it. For
tone ``k`` of data symbol ``d`` with ``n_ss`` streams it works as follows.

#. **Decisions.** On a data tone, each axis of the corrected symbol ``x_s``
   of an active stream (``s < n_ss``, Q8 grid) is sliced to the nearest
   level of the PPDU's modulation. With ``a`` bits on the axis,
   ``u = min(max(floor((x + 256 * 2^a) / 512), 0), 2^a - 1)`` and the level
   is ``l = 2u - (2^a - 1)``, so a value on a boundary goes to the upper
   level, as in the demapper. BPSK has ``a = 1`` on I and the level 0 on
   Q. On a pilot tone the levels are the known pilot values of the air
   interface page, ``l_s = L[k_p] (1 - 2 b7((d + 1 + s) mod 127))`` on I and
   0 on Q, whatever the modulation, and ``x`` is not used. Streams at and
   above ``n_ss`` have the level 0 on both axes.
#. **Unit-power scale.** The decision on the scale of ``H`` is ``c l_s``,
   where ``c = C_MAN 2^-C_EXP`` is the constellation's unit-power factor
   ``1 / sqrt(2 (M - 1) / 3)`` rounded to a 16-bit mantissa (table below).
   Pilot tones use the BPSK row, since pilots are sent at +-1.
#. **Derotation.** The received bins ``y_r`` of tone ``k``, as read from
   the symbol buffer (zero for an antenna outside the active mask), are
   turned by the same angle that the tracker applied to the tone's
   corrected symbols, ``y'_r = y_r exp(+j 2 pi phase / 2^16)``. Here
   ``phase`` is the angle of the correction in step 6 of the
   pilot-tracking section, ``-(2 pi prior(k) + phi + m k)``, as a signed
   16-bit value with ``2^16`` to one turn. ``y'`` is then in the
   frame of the training symbols, which is the frame of ``H``, and the
   tracker keeps the common phase and slope. ``y'`` is saturated to 16 bits
   per axis.
#. **Error.** ``P_r = sum_s H[r][s] l_s`` is formed exactly, then
   ``Hx_r = floor(c P_r + 1/2)`` and ``e_r = y'_r - Hx_r`` per axis, for
   each of the four receive antennas ``r``.
#. **Update.** Each entry moves by
   ``D[r][s] = floor(2^-mu c e_r conj(l_s) + 1/2)`` per axis (rounded half
   up, a single rounding of the exact value), and
   ``H'[r][s] = sat16(H[r][s] + D[r][s])``, saturated to
   ``[-32768, 32767]`` per axis. This is ``H + 2^-mu e x^H`` with ``x`` the
   decisions on the unit-power scale. Columns of inactive streams never
   change, and rows of antennas outside the mask stay zero, because their
   ``H`` and bins are zero.
#. **Gate.** A data tone is skipped when the SINR of any active stream, as
   carried with the tone from the weight bank, lies below the threshold of
   the PPDU's modulation in the table below (a mini-float compare, and a
   zero SINR is below every threshold). Below the threshold the decisions
   are little better than a guess, and an update from them would pull the
   tone's ``H`` away from the truth. Pilot tones are never skipped by the
   gate, because their values are known and an update from them is
   unbiased at any SINR.

.. list-table:: Unit-power factor and gate threshold per modulation
   :header-rows: 1

   * - Modulation
     - ``C_MAN``
     - ``C_EXP``
     - Threshold (dB)
     - Threshold mini-float (man, exp)
   * - BPSK (pilot tones take only its factor)
     - 32768
     - 15
     - -15
     - 2072, -5
   * - QPSK
     - 46341
     - 16
     - -12
     - 2068, -4
   * - 16-QAM
     - 41449
     - 17
     - -5
     - 2591, -2
   * - 64-QAM
     - 40450
     - 18
     - 1
     - 2578, 0
   * - 256-QAM
     - 40211
     - 19
     - 7
     - 2566, 2
   * - 1024-QAM
     - 40152
     - 20
     - 13
     - 2554, 4
   * - 4096-QAM
     - 40137
     - 21
     - 19
     - 2542, 6

The thresholds put the error rate of a hard decision at 0.4 per axis at
the threshold itself. They solve ``Q(sqrt(3 SINR / (M - 1))) = 0.4`` for
QAM and ``Q(sqrt(2 SINR)) = 0.4`` for BPSK, rounded to a whole dB, and the
mini-float is the nearest one to the dB value. For 64-QAM this is 1 dB, so
only the tones where one stream has nearly vanished are skipped.

The gate is this loose because a skipped tone does not come back before
the next midamble. Its SINR is computed from its own ``H``, which the gate
keeps from changing, so the tone is skipped again in every symbol while the
channel moves away from its ``H``. On a channel at 100 Hz Doppler such a
tone soon costs more EVM than the wrong decisions of a weak tone would,
and a few of them set the tap EVM of the whole PPDU. On a static channel
the gate still matters with 4096-QAM, where the rare tones with a stream
below a few dB would otherwise cost up to 0.4 dB.

Skipped tones and symbols
~~~~~~~~~~~~~~~~~~~~~~~~~

The update from symbol ``d`` is used by symbol ``d + 1``. No update is made
from the last data symbol of a PPDU (``tag.last``) or from the last data
symbol before a midamble (``M > 0`` and ``(d + 1) mod M = 0``), so no
refresh is in flight when a training pass needs the lanes, the bank or the
H store. The tones of such a symbol still pass through the updater and
each leaves a refresh record with ``skip`` set, like a tone that the gate
skipped. A record with ``skip`` set carries ``H`` as read, unchanged. It
writes nothing into the H store and sends nothing into the lanes, but it
advances the refresh write pointer, so the reader's hold sees every tone
of every updated PPDU go by. The skip pulse (``o_skip``), which feeds the
statistics, marks only the tones that the gate skipped in a symbol that is
updated, so the tones of a symbol without update do not count.

The updater takes a tone only when its context entry is valid, holds the
tone's PPDU number and is not aborted, the tag's kind is DATA, and the
entry's ``enable`` is set. Any other tone is dropped with no record and no
H store read. This check is made once, at the input, so a tone that passed
it leaves as a record even if its PPDU is aborted meanwhile. A training
read waits until the updater is empty (``o_busy`` low), which covers that
case.

Received bins
~~~~~~~~~~~~~

The bins of step 3 come from a delay line of the symbol buffer's HDR and
DATA read stream (``ytone_t``) inside the updater, not from a second read
of the symbol buffer bank. A second read would need its own slots under
the parity rule and would slow the catch-up after a stall by about 75
cycles a symbol. The delay line holds the four bins of every tone read in
a 512-word RAM behind the 1R1W wrapper, and gives them back exactly
``Y_DELAY`` cycles after they entered, where they meet the same tone from
the tracker. ``Y_DELAY`` is a parameter of the
updater (``TRACK_Y_DELAY``, 258 by default, the detector's 10 cycles and
the tracker's 248), which the top level sets to the delay from the
reader's ``o_ytone`` to the updater's input, between 2 and 512. The
tone, PPDU number, kind and data symbol index of each tone read go through
a copy of the delay line that exists only in simulation, with the same
pointers and enables, and an assertion checks that they agree with the
tracker's tone at the join. Tones read in the pilot phase and HDR tones also go
through the delay line and are never joined.

Timing
~~~~~~

Everything in the updater runs at one tone per cycle with fixed latencies,
counted from the cycle in which a tone is presented on ``i_upd``.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Tone on ``i_upd``
     - 0
   * - H store read of the tone on ``o_hrd`` (``TRACK_HRD_LAT``)
     - 14
   * - H store words on ``i_hwords`` (``HSTORE_RD_LAT`` later)
     - 16
   * - Refresh record on ``o_href``, pointer on ``o_wptr`` (``TRACK_LAT``)
     - 26
   * - Write-back into the H store RAM (``HSTORE_WB_LAT`` after the record)
     - 27

The H store read names the tone's pair word (``tone_word``) and only the
half of the tone's parity. Every taken tone is read, skipped ones
included. The loop latency from the H store read to the write-back into
its RAM, ``TRACK_HLOOP_LAT``, is 13 cycles, a fixed odd number, on the
condition that the H store's write-back port writes a record
``HSTORE_WB_LAT`` (1) cycle after it is presented, as it does for the
estimator's records. The updater's tones arrive in cycles whose parity
follows the tone's parity (the reader's slot rule, carried through fixed
latencies), so a write-back of half ``h`` always lands in a cycle of the
other parity from every read of half ``h``, and the two never meet.
Assertions check the loop latency and that the updater never presents a
read of a half in the cycle in which its own write-back to that half
lands.

The write pointer ``o_wptr`` takes the PPDU number, data symbol index and
tone of each record in the cycle the record is presented on ``o_href``,
and keeps them until the next record. It is invalid only after reset.

Refresh loop
~~~~~~~~~~~~

At the top level the record goes two ways. A record without ``skip`` is
written back into the H store one cycle after it is presented, into the
half of its tone's parity. The same record enters the MMSE lane of its
tone's parity in the same cycle, as an ``hrec_t`` of pass ``PASS_REFRESH``
with ``first`` and ``last`` clear and the PPDU's ``n_ss`` and ``sigma2``
from the record. The lane runs it in MIMO mode and the weight former writes
``G`` and the SINR of the tone into the PPDU's own bank in place, 64 cycles
later (``LANE_LAT``). A refresh record raises no pass flag and is left out
of the SINR report. The lanes take either the estimator's records or one
refresh record in a cycle, never both, because a training read waits until
no refresh tone is left in flight (below).

The loop must be odd for the parity rule. Counted from the detector's weight read of tone ``k`` (one cycle after the tone
leaves the reader), the loop to the refresh write of tone ``k`` into the
weight store is

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Weight read to the updater's input (``TRACK_Y_DELAY - 1``, the
       detector's 10 and the tracker's 248 less the read register)
     - 257
   * - Updater input to the record (``TRACK_LAT``)
     - 26
   * - Record to the lane's input (``TRACK_LANE_REG``)
     - 0
   * - Lane input to the weight write (``LANE_LAT``)
     - 64
   * - Weight read to refresh write (``TRACK_WLOOP_LAT``)
     - 347

``TRACK_WLOOP_LAT`` is odd, so a refresh write of half ``h`` always lands
in a cycle of the other parity from every read of half ``h``, as in the H
store, whose loop (``TRACK_HLOOP_LAT``) is 13 cycles. ``TRACK_LANE_REG``
puts one register in front of the lanes when ``LANE_LAT`` is odd, which
keeps the loop odd if the lane's depth changes. The top level checks the parity of
``TRACK_WLOOP_LAT`` at elaboration and, for every refresh write, that the
weight read of the same tone and bank came exactly ``TRACK_WLOOP_LAT``
cycles before. It also keeps, per bank and tone, the data symbol of the last
refresh whose weight write has landed (a skipped record counts when it
leaves the updater) and checks that every update-on DATA read of symbol
``d`` finds symbol ``d - 1`` there, except for the first data symbol after
the preamble or a midamble. The reader's held cycles between two tones may
not exceed ``TRACK_WLOOP_LAT + 5``, so a refresh that never comes fails
there instead of hanging the reader. The H store and the weight store each
assert that a refresh write never meets a read of its half. Every cycle
added to the weight loop lengthens the reader's hold after a stall by one
cycle a symbol.

The reader's pointer (``i_wptr``) is the pointer of the weight writes: the
updater's ``o_wptr`` delayed by ``TRACK_WR_LAT`` (64) cycles, the time
from a record to its weight write. The reader's hold therefore releases tone ``k`` of
symbol ``d + 1`` only after the weight write of tone ``k`` from symbol
``d`` has happened, not when its record leaves the updater. A skipped tone
moves the delayed pointer at the same time as a written one would. Counted
from the reader's issue of tone ``k``, the weight read comes 3 cycles later
and the refresh write 350 cycles later. The reader sees the pointer one
cycle after that, and the next slot of tone ``k`` is one more cycle on, so
a tone is read again at the earliest 352 cycles after its previous read. The
pointer reads as invalid while its PPDU number is not the live PPDU of its
context entry, and stays so until a new record moves it, so a PPDU number
that comes round again never meets an old pointer.

``i_refresh_busy`` is high from the cycle after an update-on DATA tone
leaves the reader (``o_ytone``) until its refresh write has landed: for
``TRACK_Y_DELAY`` cycles after each such tone, while the updater's
``o_busy`` is high, and for ``TRACK_WR_LAT`` cycles after each record. The
data tones reach the demapper with the same latency as with the update off.

Records and ports
~~~~~~~~~~~~~~~~~

The shared records are in ``ane_pkg`` (``track_cfg_t``, ``track_table_t``
and ``refresh_ptr_t``) and ``ane_track_pkg`` (the others).

.. list-table::
   :header-rows: 1

   * - Record
     - Fields
     - Meaning
   * - ``track_cfg_t``
     - enable, mu (4 bits)
     - update on, and ``H <- H + 2^-mu e x^H``
   * - ``track_table_t``
     - ``track_cfg_t`` per context entry
     - indexed by ``ppdu[0]``, as the context table
   * - ``upd_tone_t``
     - valid, first, last, pilot, pidx, tone, tag, x[4] (``cs16_t``),
       sinr (``sinr_vec_t``), phase (16 bits signed)
     - one tone of the data pass from the tracker: ``x`` and ``sinr`` as in
       ``eq_t``, ``first`` and ``last`` on the lowest and highest occupied
       tone of the symbol, ``phase`` the angle applied to the tone, full
       turn ``2^16``
   * - ``href_t``
     - valid, skip, ppdu, dsym, n_ss_m1, tone, h (``hmat_t``), sigma2
     - refresh record with ``H'`` of the tone (``H`` as read when
       ``skip`` is set), and the PPDU's streams and noise variance for the
       lane
   * - ``refresh_ptr_t``
     - valid, ppdu, dsym, tone
     - the last refresh record put out

.. list-table:: Ports of ``ane_chan_update``
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - clock, synchronous active-low reset
   * - ``i_carrier``
     - in
     - ``carrier_t``
     - bandwidth (pilot grid and LTF signs) and active-antenna mask
   * - ``i_ctx``
     - in
     - ``ctx_table_t``
     - drop check, ``n_ss``, modulation and midamble period
   * - ``i_track``
     - in
     - ``track_table_t``
     - update settings per context entry
   * - ``i_hrec``
     - in
     - ``hrec_t``
     - the estimator's lane 0 records, whose ``sigma2`` from the MIMO and
       midamble passes is kept per context entry (zero after reset) for
       ``href.sigma2``
   * - ``i_ytone``
     - in
     - ``ytone_t``
     - the reader's HDR and DATA tones, into the bin delay line
   * - ``i_upd``
     - in
     - ``upd_tone_t``
     - data pass from the tracker, ``Y_DELAY`` cycles after the same tone
       on ``i_ytone``
   * - ``o_hrd``
     - out
     - ``hrd_t``
     - H store read, registered
   * - ``i_hwords``
     - in
     - ``hwords_t``
     - H store words, ``HSTORE_RD_LAT`` cycles after the read
   * - ``o_href``
     - out
     - ``href_t``
     - refresh record, registered
   * - ``o_wptr``
     - out
     - ``refresh_ptr_t``
     - refresh write pointer, registered
   * - ``o_skip``
     - out
     - 1
     - a record of a tone skipped by the gate, with the record
   * - ``o_busy``
     - out
     - 1
     - a taken tone is between the input and ``o_href``

The input must keep these rules, and the updater asserts each of them.
Within a data symbol the tones come in ascending order, the first with
``first`` set, and the pilot tones with their index ``pidx``. The sum of the
tone and a free-running cycle count is even for every tone taken since
reset, or odd for every one, which the reader's slot rule gives. The same
tone comes on ``i_ytone`` exactly ``Y_DELAY`` cycles earlier. While the
logic is in reset (section Reset) no output is valid and ``o_busy`` is
low.

Accuracy
~~~~~~~~

The derotation uses one 16-iteration rotating CORDIC per antenna, so
``y'`` lies within ``1.5 + |y| 2^-15`` LSB per axis of the exact rotation
(the common math unit's bound). Every later step is exact integer
arithmetic as written above, with the rounding only where stated. A model
that rotates in double precision and then follows steps 4 and 5 exactly
therefore differs from the design in ``e_r`` by at most the derotation
error, and in ``D[r][s]`` by at most
``2^-mu c (|l_re| + |l_im|)`` times that error plus one LSB.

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

A tone whose ``P`` is singular has SINR 0 and a zero weight row on every
active stream, in every pass of the MMSE lanes (header, MIMO, midamble and
refresh). ``P`` counts as singular when the lane's inverter finds ``det(A)``
or ``det(E)`` of its 2x2 blocks zero at its 24-bit precision (a determinant
that rounding makes negative counts as zero). A header-pass tone whose
estimate is zero is therefore singular, as is a MIMO tone with a
rank-deficient ``H`` and ``sigma^2`` of zero. On a regular ``P`` the SINR
follows the formulas above. A stream whose column of ``H`` is zero has SINR
0 by the formula, and the lanes put out less than ``2^-16`` for it. An SINR
beyond the mini-float, such as that of a regular ``P`` with ``sigma^2`` of
zero, saturates to its largest value.

Inside the lanes each group of values shares a 12-bit signed block exponent.
Sums of exponents saturate to -2048 .. 2047 instead of wrapping, and an
all-zero group has the exponent -2048.

Feeder and FFT
==============

The feeder cuts each symbol's window out of the ingress buffer, turns it back
by the PPDU's CFO and pushes it into the FFT. The FFT takes two samples
of the window per cycle and antenna and puts out two bins, an even one and
the odd one above it, in bit-reversed order of the pair. It runs at 512, 1024
or 2048 points.
The RTL is in ``rtl/fft/`` and ``rtl/fft.f`` lists it after the common blocks.

Feeder
------

The feeder streams pairs. Pair n of a window is its samples x[n] and
x[n + N/2], for n = 0 to N/2 - 1, and each pair is read once its second
sample is in the ingress buffer. The first half of a window is therefore
already there when the second half arrives, so a window's feed starts when
its sample N/2 arrives, runs at the arrival rate and ends a few cycles
after its last sample. The gaps between pairs go through the derotator and
the FFT as gaps in valid.

The feeder holds one descriptor in a slot. While the descriptor waits
there, we compute its two start phases and watch ``i_wr_cnt`` for sample
N/2 and for the last sample of its window. At every symbol boundary the
feeder does one of three things:

* It starts the window in the slot, if its context is live, its bank
  credit is there and the push-out rule below allows it.
* It drops the descriptor, if its context is aborted, invalid or holds
  another PPDU. Nothing is pushed for it and it takes no bank.
* It pushes the symbol in the FFT out with N/2 dummy pairs (``dummy`` set,
  samples zero), when the rule below asks for it.

A window is read with one pair request per cycle on the ingress read port.
A registered flag tells whether the second sample of the pair at the read
count is below ``i_wr_cnt``, computed from the write count of the cycle
before, so the request path has no 32-bit compare. The data comes back
``INGRESS_RD_LAT`` cycles later into a 16-entry pair FIFO, and dummy pairs
take the same path without a read, so they stay in order. A window leaves
the FIFO once 8 of its pairs are waiting, and from then on as fast as its
pairs come back. For a complete window that is one pair per cycle. The
next window's reads start as soon as the last read of the current one is
issued.

Push-out rule
~~~~~~~~~~~~~

The FFT puts a window out while the N/2 pairs behind it go in, so the
symbol in the FFT leaves only when something pushes it. At the boundary
after a real window the feeder starts the next window at once only if that
window is complete in the ingress buffer, its context is live and its bank
credit is there. It then goes in at one pair per cycle and pushes the
symbol out as fast as a flush would. In every other case the feeder
flushes with N/2 dummy pairs at one per cycle, so every real symbol leaves
the FFT within N/2 cycles (plus the pipelines) of its last pair. A
descriptor that is still being loaded into the slot (its phases take four
cycles) is waited for before a flush is chosen.

When the FFT holds no real symbol (after a flush or from reset), the next
window starts as soon as its sample N/2 is written and its credit is there,
and streams. The flush never delays a symbol, because the next window's
sample N/2 arrives N/2 samples after the last sample of the window before
it when LTF2 follows LTF1, and at least N/16 + N/2 samples after it
otherwise. At 2048 points that is 1152 or 1296 cycles against about
1085 cycles from the last sample to the end of the flush.

A window that has started is fed to its end even if its context is aborted
meanwhile, because the ingress buffer keeps writing, and the boundary after
it then flushes.

The feeder never looks at the symbol kind. Every window is N samples from
the descriptor's start count, turned by the phase of its offset, and the
tag goes through unchanged. MID windows of a midamble therefore need
nothing of their own. The sequencer places them N/64 before the useful part
with CP 1/4, as it places MLTF windows, and their ``dsym`` and ``mid`` ride
in the tag. Their offsets are whole multiples of N/16 samples like every
other window's, so the 16-tone bin offset of an integer CFO needs no NCO
correction for them either (specification, operating limits).

Bank credits
~~~~~~~~~~~~

The FFT writes a window into its symbol-buffer bank while the window is
pushed out, so the window must not start before its bank is free. The
feeder keeps one credit per bank, both set by reset. Real windows take
banks 0, 1, 0, 1 and so on from reset, counted when they start, whether or
not their PPDU is aborted later, and dummy windows take no bank. A real
window starts only with the credit of its bank, and starting it clears the
credit. The symbol buffer's one-cycle pulse on ``i_bank_release[b]``, sent
when the reader has finished or dropped the symbol in bank b, sets it
again. Window k therefore starts only after the reader of window k - 2 has
released bank k mod 2.

The credit is checked once, at the start. At 2048 points and CP 1/16 the
release of symbol k - 2 comes about 540 cycles before sample N/2 of
symbol k, so in normal operation no window waits for a credit. A window
that does wait lets the symbol in the FFT go out by a flush, which needs
no bank of its own.

Derotation
~~~~~~~~~~

The NCO phase of window sample ``i`` is
``cfo * (tag.offset - N/64 + i) mod 2^32``, which is ``cfo * (n - T0)`` for
absolute sample ``n``, because the window starts at ``T0 - N/64 + offset``.
The start phase is one 32 x 23-bit product taken in two parts (32 x 12 and
20 x 11 bits, low bits only), one multiply per pipeline stage. The start
phase of sample N/2 adds ``cfo << (log2 N - 1)`` to it in the next stage,
so the two phases of a pair are exactly N/2 samples of CFO apart. The
derotator ``ane_nco`` keeps one 32-bit accumulator per sample of the pair,
loads both start phases with the first pair and adds ``cfo`` with every
later pair, so the phase is exact across windows and CP skips. The top
16 bits of each phase, rounded, drive one ``ane_cordic_rot`` per sample and
antenna (eight in all, 16 iterations) with the negated angle. Each 12-bit
sample enters the CORDIC multiplied by 8, so even a full-scale corner
sample (magnitude 23,171) never clips in 16 bits, whatever the angle.

Feeder ports
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock, synchronous active-low reset
   * - ``i_carrier``
     - in
     - ``carrier_t``
     - FFT size from ``bw``, changed only while ``o_idle`` is set
   * - ``i_desc_valid``, ``i_desc``, ``o_desc_ready``
     - in, in, out
     - ``desc_t``
     - symbol descriptors in order, with ``o_desc_ready`` registered and low
       in reset
   * - ``i_wr_cnt``
     - in
     - 32 bits
     - count of the next sample the ingress buffer writes
   * - ``o_rd_valid``, ``o_rd_cnt``, ``i_rd_ready``
     - out, out, in
     - 32 bits
     - pair read request for the samples at ``o_rd_cnt`` and
       ``o_rd_cnt + N/2``, held until taken
   * - ``i_rd_data_valid``, ``i_rd_data``
     - in
     - ``ant12_pair_t``
     - read data, ``INGRESS_RD_LAT`` cycles after each taken request
   * - ``o_keep_valid``, ``o_keep_cnt``
     - out
     - 32 bits
     - oldest sample still needed, the first sample of the next pair of the
       window being read or else the start of the window in the slot
   * - ``i_bank_release``
     - in
     - 2 bits
     - one-cycle pulse per symbol-buffer bank when its reader releases it
   * - ``i_ctx``
     - in
     - ``ctx_table_t``
     - context table, for drops
   * - ``o_fft``
     - out
     - ``fft_in_t``
     - registered pairs with ``first``, ``last``, ``dummy`` and ``tag``
   * - ``o_idle``
     - out
     - logic
     - no descriptor, read, pair or real symbol in the feeder or the FFT

The descriptor handshake is the usual one. Once ``i_desc_valid`` is high,
the source must hold it, and ``i_desc`` unchanged, until a cycle with
``o_desc_ready`` high takes the descriptor. The assertions
``a_desc_valid_held`` and ``a_desc_stable`` check this at the feeder's
input.

``o_idle`` is set when the feeder is at a boundary with an empty slot, no
real symbol is left in the FFT and, since the last pair left the FIFO,
enough cycles have passed to cover the derotator and the FFT pipeline
(``FFT_PIPE_CYCLES`` + 25).

Feeder timing
~~~~~~~~~~~~~

A pair reaches ``o_fft`` 22 cycles after it leaves the pair FIFO (phase,
angle, 19 CORDIC cycles and the output register). With the read port ready
in every cycle, a streaming window's pairs reach the FFT within 40 cycles
of their second sample being written, and the last pair of a real symbol
is followed by its N/2 push-out pairs within N/2 + 9 cycles. A window
reaches the FFT at least 35 cycles after the release of its bank. All
three figures are from the unit test below.

The derived bounds that depend on this timing are given per symbol at
2048 points, where they are tightest. A symbol is completely in the symbol
buffer about 40 + 1024 + 10 cycles after its last sample, plus the FFT
pipeline (under 100 cycles), so within about 1170 cycles. In the earlier
single-path design a symbol waited one symbol period (up to 2880 cycles)
for the next window to push it out.

.. list-table:: Bounds at 2048 points that follow from the feed timing
   :header-rows: 1

   * - Bound
     - Derivation
     - Value
   * - Header request's last beat, after the HDR's last sample
     - the HDR read starts at the later of the HDR in the symbol buffer
       (about 1170) and the header-pass flag (1341), then 64 pilots, the
       tracker, 1856 tones and the framer (2193), decoder always ready
     - about 3700 cycles (3536 by ``make test-top_targets_320``)
   * - Latest header verdict that costs nothing
     - MLTF4's sample N/2 arrives 4.5 N samples (10,368 cycles) after the
       HDR's last sample, less about 3700, less about 10 cycles of decode,
       descriptor issue and start phases
     - about 6650 cycles after the request's last beat
   * - Latest header timeout ahead of an ingress overflow
     - while MLTF4 is withheld nothing keeps its samples, and its first
       sample reaches the 4080-sample lag 4 N + 4081 samples (13,807 cycles)
       after the HDR's last sample, less about 3700, less 14 cycles of the
       timeout and abort
     - about 10,100 cycles of ``HDR_TIMEOUT``
   * - Return to search after a header timeout
     - about 3700 + ``HDR_TIMEOUT`` + 4, about 5140 cycles with the reset
       value 1440
     - about 14.3 us after the HDR's last sample

At 512 and 1024 points the same windows are 10,368 and 13,807 or more
cycles long, while the header request ends earlier (fewer tones, a
shorter flush), so the 2048-point figures bound every size. The reset
value of ``HDR_TIMEOUT`` (1440 cycles, 4 us) leaves about 5,200 cycles of
margin against the verdict that costs nothing.

FFT
---

Each antenna's FFT has two paths. The window comes in as pairs, ``x[n]`` and
``x[n + N/2]`` for n = 0 to N/2 - 1 in order. A radix-2 stage
(``ane_fft_split``) forms their sum ``a[n] = x[n] + x[n + N/2]`` and their
turned difference ``b[n] = (x[n] - x[n + N/2]) W(N)^n``. Bin 2k of the
window is bin k of ``a`` and bin 2k + 1 is bin k of ``b``, so two SDF cores
of N/2 points (256, 512 or 1024) give the even and the odd bins. For example
at 2048 points pair k = 3 carries bins 6 and 7, and pair k = 1023 carries
bins 2046 and 2047, which are tones -2 and -1.

Both cores are instances of ``ane_fft_sdf``, four antenna lanes wide. They
get the same valid, position, size and scaling, so they move in step, and
the output takes its position from the even core. An assertion checks that
the two agree.

The radix-2 stage keeps every bit, because the sum and the difference of two
18-bit inputs fit the 22-bit word. The twiddle ``W(N)^n`` is read as
``W(2048)^(n 2048 / N)`` from the same table as the cores' twiddles. Its
multiplier has two pipeline stages (the products, then the sums with
rounding), and the sum waits beside it, so the stage takes four cycles.

A core has ten butterflies with delays 512 down to 1. A twiddle multiplier
follows the butterflies of delay 256, 64, 16 and 4, and the butterflies of
delay 256, 64, 16, 4 and 1 also multiply the last quarter of their block by
-j, which is the trivial twiddle of a radix-2^2 pair. A smaller size enters
further down the chain. Cores of 1024 points (2048-point FFT) start at the
butterfly of delay 512, cores of 512 points at delay 256 and cores of 256
points at delay 128.

Every pair carries its position in the window, counted at the input. Each
butterfly derives its half, its -j quarter and its output position from that
count, and each twiddle site derives its exponent from it, so the pipeline
advances only on valid and gaps cost nothing but time. The twiddle after the
butterfly of delay D multiplies sample ``q`` by ``W(4D)^(m (k0 + 2 k1))``,
where ``m`` is ``q mod D``, ``k1`` is bit ``log2 D`` of ``q`` and ``k0`` the
bit above it, cut to the core size. The same formula gives the radix-2
twiddle of a 512-point core at the delay-256 site, because ``k0`` is then
always zero. Every twiddle comes from a generated table of one octant of the
2048-point circle (257 entries of cos and sin in Q1.14) in
``ane_fft_twiddle_pkg.sv``, which ``python3 rtl/fft/ane_fft_twiddle_gen.py``
writes. ``ane_fft_twiddle_lut`` folds an angle onto the octant, and the
radix-2 stage and every twiddle site have their own copy.

Delay lines of 16 and more are circular buffers in ``ane_ram_1r1w``, read one
entry ahead so the head is ready when the next sample arrives. Lines of 32
and more exceed 4,096 bits and map to macros, the others are flops. Each word
is one complex 22-bit sample for each of the four antennas. Lines of 256 and
512 are split into column groups of one macro width (64, 64 and 48 bits), and
each group has its own write pointer and read address registers, so that an
address net drives at most four macros. The copies carry the ``keep``
attribute, because synthesis would otherwise join equal registers again.

.. list-table:: Delay-line memory
   :header-rows: 1

   * - Size
     - Words per core and antenna
     - Words per antenna
   * - 512
     - 255
     - 510
   * - 1024
     - 511
     - 1022
   * - 2048
     - 1023
     - 2046

The memories are sized for 2048 points, 2046 words of 44 bits per antenna or
360,096 bits in all. The lines of 32 to 512 take 27 ``fakeregfile_128x64``
tiles per core, 54 in all, where the single-path FFT had 2047 words per
antenna in 51 tiles. The short lines fill only part of their tile.

Output
~~~~~~

Pairs leave in bit-reversed order of k over log2(N/2) bits. ``o_out.pair``
is the natural k (0 to N/2 - 1), ``y[0]`` is bin 2k and ``y[1]`` is bin
2k + 1, in natural DFT numbering (bin b is tone b below N/2 and tone b - N
from N/2 up). ``o_out.last`` marks the last pair of a symbol and
``o_out.tag`` is the tag of the symbol. A symbol's tag waits in a four-entry
FIFO from its first pair in to its first pair out. Dummy symbols go through
the pipeline like any other, but their bins are not put out.

The first pair of a symbol leaves a fixed number of cycles after the
symbol's last pair goes in, and the remaining N/2 - 1 pairs follow as the
next window's pairs (real or dummy) go in, one for each input pair. When the
feeder flushes with N/2 dummy pairs at one per cycle, a symbol's last pair
therefore leaves N/2 - 1 cycles after its first.

.. list-table:: Latency, ``make test-fft``
   :header-rows: 1

   * - Size
     - Last pair in to first pair out (cycles)
   * - 512
     - 26
   * - 1024
     - 31
   * - 2048
     - 32

The size follows ``i_carrier.bw`` and may change only while the feeder is
idle. A change clears the position count and the tag FIFO.

Word lengths and scaling
~~~~~~~~~~~~~~~~~~~~~~~~

Inputs are 16 bits. Inside the pipeline every sample has 22 bits, two of them
below the input LSB, and twiddles have 16 bits (Q1.14). The bins leave as
``DFT(x) / 2^S``, rounded half up and saturated to 16 bits.

.. list-table::
   :header-rows: 1

   * - Size
     - S
     - Core butterflies that halve
   * - 512
     - 6
     - delay 32 down to 1
   * - 1024
     - 6
     - delay 32 down to 1
   * - 2048
     - 7
     - delay 64 down to 1

The radix-2 stage and the first butterflies of the cores keep every bit, so a
small signal does not lose precision early, and the last S butterflies halve
with rounding half up. Every core butterfly and every twiddle product
saturates at 22 bits, so an input past the expected range clips instead of
wrapping. The highest input level of the specification (-6 dBFS of 12 bits)
reaches the FFT at -12 dBFS after the feeder's gain of 8. With S as in the
table, the mean bin power is then -21 dBFS at 512 and 2048 points and
-18 dBFS at 1024 points, which leaves room for tones that the channel lifts
well above the mean. The lowest input level (-30 dBFS) puts the bins 24 dB
lower, where the rounding of the 16-bit bins sets the SQNR (see the tests
below).

FFT ports
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock, synchronous active-low reset
   * - ``i_carrier``
     - in
     - ``carrier_t``
     - FFT size from ``bw``
   * - ``i_in``
     - in
     - ``fft_in_t``
     - one pair per valid, ``x[n]`` in ``s[0]`` and ``x[n + N/2]`` in
       ``s[1]``, ``first`` at n = 0 and ``last`` at n = N/2 - 1
   * - ``o_out``
     - out
     - ``fft_out_t``
     - registered bins 2k and 2k + 1, k in bit-reversed order with natural
       ``pair``

Tests
-----

``make test-fft`` runs ``dv/unit/fft/``. It runs three cases at each size.
The first sends seven windows back to back (three Gaussian at -12 dBFS, one
of full-scale 12-bit uniform samples times 8 as the feeder makes them, one
tone per antenna at 0.9 of full scale after scaling, one Gaussian at
-30 dBFS and one at -36 dBFS) and a dummy window that pushes the last one
out. The second sends a Gaussian, a full-scale and a Gaussian window with
30 % of the input cycles idle, each flushed by N/2 dummy pairs at one per
cycle as the feeder flushes. The third sends two Gaussian windows back to
back with 30 % idle cycles, the closing dummy window included. The levels
are relative to the 16-bit FFT input (complex RMS over 32,768), so -12 and
-36 dBFS are the top and the bottom of the specification's input range
after the feeder's gain of 8.

The bench feeds each window as pairs and checks every output against the
NumPy FFT divided by ``2^S``:

* ``y[0]`` against bin 2k and ``y[1]`` against bin 2k + 1 of the pair's k,
  each within 6 LSB (a bin taken from the wrong place is off by about its
  own size),
* the bit-reversed order of k, the ``last`` flag and the tag, that every
  pair comes out once and that no dummy window comes out,
* a fixed latency from the last pair in to the first pair out,
* that a symbol leaves in N/2 cycles when the pairs behind it come one per
  cycle, and that back-to-back symbols leave with no idle cycle.

It runs the sizes in the order 512, 1024, 2048 without reset, and the FFT
starts from a random register state.

The bench requires an SQNR of 55 dB on the first three symbol types, 50 dB
at -30 dBFS and 45 dB at -36 dBFS. The measured SQNR per size is on the
accuracy page. The worst bin error seen is 1.6 LSB.

In a standalone synthesis (``make synth SYN_TOP=ane_fft``) the two-path FFT
has 170,758 cells and 54 register-file tiles, against 97,220 cells and 51
tiles for the single-path FFT it replaces. The synthesis estimate meets the
360 MHz clock with 11 ps to spare on a twiddle product, and static timing
at the slow corner meets it with 470 ps on a twiddle product too. Before
the delay lines were split into column groups, one read address drove the
12 macros of the delay-512 line in both cores (synthesis had joined the two
cores' pointers), and static timing missed by 352 ps on that net. The
radix-2 stage alone (``SYN_TOP=ane_fft_split``) meets the clock at the slow
corner with 370 ps of slack.

``make test-feeder`` runs ``dv/unit/feeder/``. A behavioral ingress buffer
holds a sample hash that the NumPy model computes too, writes 2, 4 or 8
samples per 9 cycles (or has everything written at the start, to build a
backlog), returns each pair ``INGRESS_RD_LAT`` cycles after its request and
in some cases drops its ready for 1 to 4 cycles at random. Descriptor
streams follow the air interface for one or two PPDUs per case, with aborts
at LTF2, MLTF2 and MLTF3. Two cases carry midambles: 33 data symbols with
M = 16 and four MID windows per midamble, and 18 data symbols with M = 16,
two MID windows and an abort at the second of them. The MLTF4 descriptor is held back until 200
samples after its window is complete, as the header verdict would hold it.
A symbol-buffer model counts real windows as they reach the FFT, gives
window k bank k mod 2, reads it once N/2 more pairs have pushed it out and
releases the bank with a one-cycle pulse a random time of up to 9,000
cycles later. The bench checks:

* both samples of every pair of every fed window against the derotated
  NumPy window (3 LSB per sample and 1 LSB rms per window), which checks
  the pairing, the window cut and both NCO phases across windows and CP
  skips,
* the tags (with ``dsym`` and ``mid`` of MID windows), the window order,
  and that dropped windows never appear,
* that no pair is read before its second sample is written and no read
  falls below the keep count, so no window starts before its sample N/2,
* that a dummy window only follows a real symbol, and never when the next
  window was complete, live and had its bank free well before the
  boundary,
* that a real window pushes a real symbol out only when it was complete,
  and that every real symbol is pushed out by N/2 pairs within N/2 + 24
  cycles of its last pair when the ready never drops,
* that every real window reaches the FFT with its bank released at least
  30 cycles earlier, so no window starts without its credit,
* when the ready never drops, that a window never stalls for a pair whose
  second sample was written 40 cycles earlier, and that a window with
  nothing to push out starts within 48 cycles once its descriptor is in, the
  second sample of its pair 7 is written and its bank is free, which also shows that both
  credits are there from reset,
* that windows stream in every case with live writes, that in the backlog
  cases no window streams, some push the symbol before them out, and with
  the ready never dropping no window has gaps,
* that no real symbol is left in the FFT at the end.

Two more runs of the bench check the descriptor assertions. In one the
source withdraws a waiting descriptor for a cycle, and in the other it
changes its start count, each time once a descriptor has been taken and the
slot is full. Each run passes only if it fails on the matching assertion.

.. list-table:: Feeder cases, seed 1
   :header-rows: 1

   * - Size
     - Windows
     - Streamed
     - Pushed out by the next
     - Dummy windows
     - Credit wait cycles
     - Notes
   * - 512
     - 14
     - 13
     - 0
     - 14
     - 0
     - abort at MLTF2
   * - 512
     - 10
     - 3
     - 1
     - 9
     - 16,951
     - long bank holds
   * - 1024
     - 11
     - 2
     - 2
     - 9
     - 19,060
     - abort at LTF2, ready drops
   * - 2048
     - 15
     - 14
     - 0
     - 15
     - 0
     - abort at MLTF3, ready drops
   * - 2048
     - 9
     - 7
     - 0
     - 9
     - 6,180
     - long bank holds, CFO 1.25 MHz
   * - 1024
     - 10
     - 0
     - 3
     - 7
     - 6,976
     - backlog, ready drops
   * - 2048
     - 9
     - 0
     - 4
     - 5
     - 0
     - backlog
   * - 512
     - 48
     - 47
     - 0
     - 48
     - 0
     - two midambles of four MID windows
   * - 512
     - 25
     - 24
     - 0
     - 25
     - 0
     - abort at the second MID window, ready drops

A window counts as streamed when its first pair reaches the FFT before its
last sample is written. Credit wait cycles are cycles in which a window
could have started but for its bank. In the backlog cases only every
other window can push the one before it out, because window k + 2 needs
the release of window k, which its reader can only give after window k + 1
has pushed it out.

Both benches also run under Verilator 5.052. The feeder and the FFT are
synthesized with the whole block (``make synth``) and each laid out on its
own (``make pnr``), with the streaming compares and the delay-line macros in
place. The implementation page gives their figures.

Known limits
------------

When ``i_rd_ready`` stays low for longer than the prefill covers, the window
reaches the FFT with gaps. The bins are still right, but the symbol leaves
later. With the ingress buffer serving one read per cycle this does not
happen. The FFT processes all four lanes whatever ``ant_mask`` says.

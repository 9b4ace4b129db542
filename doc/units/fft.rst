Feeder and FFT
==============

The feeder cuts each symbol's window out of the ingress buffer, turns it back
by the PPDU's CFO and pushes it into the FFT. The FFT is four radix-2^2
single-delay-feedback cores, one per antenna, that share one control and one
set of delay-line memories. It runs at 512, 1024 or 2048 points, takes one
sample per cycle per antenna and puts the bins out in bit-reversed order.
The RTL is in ``rtl/fft/`` and ``rtl/fft.f`` lists it after the common blocks.

Feeder
------

The feeder streams. A window is fed while its samples arrive in the ingress
buffer, so its feed ends a few cycles after its last sample is written, and
the gaps between samples go through the derotator and the FFT as gaps in
valid.

The feeder holds one descriptor in a slot. While the descriptor waits there,
we compute its start phase and watch ``i_wr_cnt`` for the first and for the
last sample of its window. At every symbol boundary the feeder does one of
three things:

* It starts the window in the slot, if its context is live and the window may
  start under the flush rule below. A window may start once its first sample
  is written, except where it would push out a symbol that wants a flush. It
  must then be complete.
* It drops the descriptor, if its context is aborted, invalid or holds another
  PPDU. Nothing is pushed for it.
* It flushes the FFT with N dummy samples (``dummy`` set, samples zero), as
  the flush rule below asks.

A window is read with one request per cycle on the ingress read port, and
each request waits until its sample is written. A registered flag tells
whether the sample at the read count is below ``i_wr_cnt``, computed from the
write count of the cycle before, so the request path has no 32-bit compare.
The ingress publishes its write count in pairs and up to 10 samples behind
what it accepted, which only delays a read. The data comes back
``INGRESS_RD_LAT`` cycles later into a 16-entry sample FIFO, and dummy
samples take the same path without a read, so they stay in order. A window
leaves the FIFO once 8 of its samples are waiting, and from then on as fast
as its samples come back. For a complete window that is one sample per
cycle, and short drops of ``i_rd_ready`` are absorbed by those 8 samples. A
longer stall, or a streaming window, shows up as gaps in ``o_fft.valid``,
which the FFT tolerates. The next window's reads start as soon as the last read of the
current one is issued.

Flush rule
~~~~~~~~~~

An SDF core puts a symbol out while the next one goes in, so the symbol in
the FFT leaves only when the next window or a dummy window pushes it. The
table gives what the feeder does at a boundary while the FFT holds a real
symbol.

.. list-table::
   :header-rows: 1

   * - Size
     - Next window complete
     - Next window not complete, or no descriptor
   * - 512, 1024
     - start it at one sample per cycle
     - flush at once, then stream the next window
   * - 2048
     - start it at one sample per cycle
     - stream the next window once its first sample is written, or flush if
       the symbol has ``tag.last`` set or its context is no longer live

When the FFT holds no real symbol (after a flush or from reset), the next
window streams as soon as its first sample is written. At 512 and 1024 points
a symbol therefore leaves about N cycles after its last sample, and the next
window, which the flush has left partly written, then catches up with the
writes. At 2048 points a symbol leaves as the next window streams in, about
one symbol period after its last sample.

At 2048 points this covers every way a PPDU can end. A PPDU that finishes
sends its last DATA symbol with ``tag.last``, and one that is aborted for any
reason (header CRC, header timeout, overflow, signal loss) has its context
marked aborted. In normal operation the feeder therefore never waits at 2048
points for a descriptor that will not come. For example MLTF3 stays in the
FFT while the sequencer withholds MLTF4 for the header verdict, and MLTF4
pushes it out. If the header fails, the abort marks the context and MLTF3 is
flushed.

The decision is taken when the feeder reaches the boundary. A descriptor
that is still being loaded into the slot (its phase takes three cycles) is
waited for before a flush is chosen. A window that has started is fed to its
end even if its context is aborted meanwhile, because the ingress buffer
keeps writing, and the abort then turns the boundary after it into a flush.

Bank rule
~~~~~~~~~

Real windows are given symbol-buffer banks 0, 1, 0, 1 and so on from reset,
counted when they start, whether or not their PPDU is aborted later. Dummy
windows get no bank.

The SDF core puts out bin 0 of a symbol 27 to 33 cycles after the symbol's
last sample (see the FFT output timing below), and the other bins as the
next window goes in. The first write into a symbol's bank is therefore
caused by the symbol's own last sample, not by the next window. The feeder
holds the read request of that last sample until ``i_bank_busy`` is clear
for the window's bank, that is until the reader has released the symbol two
back. Once clear, the bit stays clear until this symbol's bin 0 arrives,
because no other symbol is written into that bank in between. The next
window or a flush then needs no check of its own, and the feeder never
waits at the boundary for a bank.

Seen at the FFT output, the hold falls exactly between two symbols. The
previous symbol's last bin has left with the current window's sample
N - 2, and nothing of the current symbol has left yet.

Note that a bank check at the boundary after the window would come one
sample too late. Bin 0 has turned the bank busy by then, and at 2048 points
the feeder would wait for a release that needs the next window to push the
symbol out. That deadlock
ends only in an ingress overflow.

Derotation
~~~~~~~~~~

The NCO phase of window sample ``i`` is
``cfo * (tag.offset - N/64 + i) mod 2^32``, which is ``cfo * (n - T0)`` for
absolute sample ``n``, because the window starts at ``T0 - N/64 + offset``.
The start phase is one 32 x 23-bit product taken in two parts (32 x 12 and
20 x 11 bits, low bits only), one multiply per pipeline stage. Inside the
window the accumulator adds ``cfo`` per sample, so the phase is exact across
windows and CP skips. The top 16 bits of the phase, rounded, drive one
``ane_cordic_rot`` per antenna (16 iterations) with the negated angle. Each
12-bit sample enters the CORDIC multiplied by 8, so even a full-scale corner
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
     - sample read request, held until taken
   * - ``i_rd_data_valid``, ``i_rd_data``
     - in
     - ``ant12_t``
     - read data, ``INGRESS_RD_LAT`` cycles after each taken request
   * - ``o_keep_valid``, ``o_keep_cnt``
     - out
     - 32 bits
     - oldest sample still needed, the next read of the window being read or
       else the start of the window in the slot
   * - ``i_bank_busy``
     - in
     - 2 bits
     - symbol-buffer bank holds an unreleased symbol
   * - ``i_ctx``
     - in
     - ``ctx_table_t``
     - context table, for drops and the 2048-point flush
   * - ``o_fft``
     - out
     - ``fft_in_t``
     - registered feed with ``first``, ``last``, ``dummy`` and ``tag``
   * - ``o_idle``
     - out
     - logic
     - no descriptor, read, sample or real symbol in the feeder or the FFT

``o_idle`` is set when the feeder is at a boundary with an empty slot, no
real symbol is left in the FFT and 58 cycles have passed since the last
sample left the FIFO, which covers the derotator and the FFT pipeline.

Feeder timing
~~~~~~~~~~~~~

A sample reaches ``o_fft`` 22 cycles after it leaves the sample FIFO (phase,
angle, 19 CORDIC cycles and the output register). A streaming window's
samples reach the FFT input within 40 cycles of being written, which the
unit test checks. Because the next window's reads overlap the end of the
current one, two complete windows reach the FFT one idle cycle apart
(measured in the backlog cases), so a window that catches up costs N + 1
cycles. A bank release reaches the FFT input as the held last sample 26
cycles later.

The feeder's lag is the distance from the ingress write count to
``o_keep_cnt``, and the ingress buffer flags an overflow at 4080 samples.
The table gives the lag measured in the top-level cases with a probe on the
two counts (seed 1 at 160 MHz, seed 3 at 320 MHz, four PPDUs and 38 windows
each). The last column is the closest a taken read came to the write count.

.. list-table:: Feeder lag in the top-level cases, in samples
   :header-rows: 1

   * - Case
     - At the LTF1 start
     - At later window starts
     - Highest
     - Closest read
     - Bank wait cycles
   * - ``one_stream.mixed_160``
     - 1130 to 1132
     - 200 to 1020
     - 1134
     - 1
     - 0
   * - ``one_stream.mixed_320``
     - 2196 to 2198
     - 1 to 1970
     - 2200
     - 1
     - 0

The LTF1 descriptor reaches the feeder about 1130 samples (160 MHz) or 2200
samples (320 MHz) after the LTF1 window's first sample, which sets the
highest lag. The following windows catch up with the writes. At 160 MHz
every window from MLTF2 on starts 200 or 392 samples behind, which is what
its flush lets arrive, and at 320 MHz from MLTF2 on every window starts one
or two samples behind and the 38 windows need 4 flushes, one per PPDU. The
header verdict gate at MLTF4 cost no cycles in these cases.

FFT
---

The pipeline has eleven butterflies with delays 1024 down to 1. A twiddle
multiplier follows the butterflies of delay 1024, 256, 64, 16 and 4, and the
butterflies of delay 256, 64, 16, 4 and 1 also multiply the last quarter of
their block by -j, which is the trivial twiddle of a radix-2^2 pair. A
smaller size enters further down the chain. 1024 points skips the first
butterfly and its twiddle, and 512 points also skips the second butterfly.

Every sample carries its position in the symbol, counted at the input. Each
butterfly derives its half, its -j quarter and its output position from that
count, and each twiddle site derives its exponent from it, so the pipeline
advances only on valid and gaps cost nothing but time. The twiddle after the
butterfly of delay D multiplies sample ``q`` by ``W(4D)^(m (k0 + 2 k1))``,
where ``m`` is ``q mod D``, ``k1`` is bit ``log2 D`` of ``q`` and ``k0`` the
bit above it, cut to the FFT size. The same formula gives the radix-2
twiddles of 512 points at the delay-256 site and of 2048 points at the
delay-1024 site, because ``k0`` is then always zero. The twiddles come from a
generated table of one octant of the 2048-point circle (257 entries of
cos and sin in Q1.14) in ``ane_fft_twiddle_pkg.sv``, which
``python3 rtl/fft/ane_fft_twiddle_gen.py`` writes.

Delay lines of 16 and more are circular buffers in ``ane_ram_1r1w``, read one
entry ahead so the head is ready when the next sample arrives. Lines of 32
and more exceed 4,096 bits and map to macros, the others are flops.

Output
~~~~~~

Bins leave in bit-reversed order. ``o_out.bin`` is the natural bin index
(``0`` to ``N - 1``) of each output, ``o_out.last`` marks the last output of a
symbol and ``o_out.tag`` is the tag of the symbol. A symbol's tag waits in a
four-entry FIFO from its first sample to its first bin. Dummy symbols go
through the pipeline like any other, but their bins are not put out.

The first bin of a symbol leaves a fixed number of cycles after the symbol's
last sample goes in, and the remaining N - 1 bins follow as the next window's
samples (real or dummy) go in, one for each input sample.

.. list-table::
   :header-rows: 1

   * - Size
     - Last sample in to first bin out (cycles)
   * - 512
     - 27
   * - 1024
     - 28
   * - 2048
     - 33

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
     - Butterflies that halve
   * - 512
     - 6
     - delay 32 down to 1
   * - 1024
     - 6
     - delay 32 down to 1
   * - 2048
     - 7
     - delay 64 down to 1

The first butterflies keep every bit, so a small signal does not lose
precision early, and the last S butterflies halve with rounding half up.
Every butterfly and every twiddle product saturates at 22 bits, so an input
past the expected range clips instead of wrapping. The highest input level of
the specification (-6 dBFS of 12 bits) reaches the FFT at -12 dBFS after the
feeder's gain of 8. With S as in the table, the mean bin power is then
-21 dBFS at 512 and 2048 points and -18 dBFS at 1024 points, which leaves
room for tones that the channel lifts well above the mean. The lowest input
level (-30 dBFS) puts the bins 24 dB lower, where the rounding of the 16-bit
bins sets the SQNR (see the tests below).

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
     - one sample per valid, ``first`` at sample 0 and ``last`` at N - 1
   * - ``o_out``
     - out
     - ``fft_out_t``
     - registered bins in bit-reversed order with natural ``bin``

Tests
-----

``make test-fft`` runs ``dv/unit/fft/``. For each size it sends seven symbols
back to back (three Gaussian at -12 dBFS, one of full-scale 12-bit uniform
samples times 8 as the feeder makes them, one tone per antenna at 0.9 of
full scale after scaling, one Gaussian at -30 dBFS and one at -36 dBFS) and
then two Gaussian symbols with 30 % of the input cycles idle. Each run ends
with a dummy window that pushes the last symbol out. The levels are relative
to the 16-bit FFT input (complex RMS over 32,768), so -12 and -36 dBFS are
the top and the bottom of the specification's input range after the feeder's
gain of 8.

The bench checks every bin against the NumPy FFT divided by ``2^S``, the
bit-reversed order, the ``last`` flag, the tag, that every bin comes out once,
a fixed latency, and that back-to-back symbols leave with no idle cycle, which
is the one sample per cycle throughput at 2048 points. It runs the sizes in
the order 512, 1024, 2048 without reset, and the FFT starts from a random
register state.

The bench requires an SQNR of 55 dB on the first three symbol types and
less on the two low levels. The bounds and the measured SQNR per size are
on the accuracy page.

``make test-feeder`` runs ``dv/unit/feeder/``. A behavioral ingress buffer
holds a sample hash that the NumPy model computes too, writes 2, 4 or 8
samples per 9 cycles and publishes its write count in pairs, as the ingress
does (or has everything written at the start, to build a backlog), returns reads after ``INGRESS_RD_LAT`` cycles and drops its ready
for 1 to 4 cycles at random. Descriptor streams follow the air interface for
one or two PPDUs per case, with aborts at LTF2, MLTF2 and MLTF3. The MLTF4
descriptor is held back until 200 samples after its window is complete, as
the header verdict would hold it. A symbol-buffer model sets a bank busy
when the last sample of a real window goes in, starts its read once the next
window or a flush has pushed N - 1 more samples, and releases it after a
random time of up to 9,000 cycles after that. The bench checks:

* every sample of every fed window against the derotated NumPy window (3 LSB
  per sample and 1 LSB rms per window), which checks the window cut and the
  NCO phase across windows and CP skips,
* the tags, the window order, and that dropped windows never appear,
* that a dummy window only follows a real symbol, at 2048 points only a last
  or aborted one, and at 512 and 1024 points only when the next window was
  not complete,
* that a real window follows a real symbol directly at 512 and 1024 points
  only when it was complete, and at 2048 points never after a last symbol,
* that the last sample of every real window finds its bank released, and
  that it follows the release within 32 cycles when the ready never drops,
* that reads never pass the write count and never fall below the keep
  count,
* that windows start before they are complete in every case with live
  writes, and that in the backlog cases no window streams and, when the
  ready never drops, no window has gaps,
* when the ready never drops, that a window never stalls for a sample that
  was written 40 cycles earlier, and that a window the FFT can take starts
  within 48 cycles once its descriptor is in and its first 8 samples are
  written,
* that no real symbol is left in the FFT at the end.

.. list-table:: Feeder cases, seed 1
   :header-rows: 1

   * - Size
     - Windows
     - Streamed
     - Dummy windows
     - Bank wait cycles
     - Notes
   * - 512
     - 14
     - 13
     - 14
     - 0
     - abort at MLTF2
   * - 512
     - 10
     - 7
     - 8
     - 13370
     - long bank holds
   * - 1024
     - 11
     - 3
     - 5
     - 15651
     - abort at LTF2, ready drops
   * - 2048
     - 15
     - 12
     - 2
     - 0
     - abort at MLTF3, ready drops
   * - 2048
     - 9
     - 8
     - 1
     - 6446
     - long bank holds, CFO 1.25 MHz
   * - 1024
     - 10
     - 0
     - 1
     - 6420
     - backlog, ready drops
   * - 2048
     - 9
     - 0
     - 1
     - 0
     - backlog

A window counts as streamed when its first sample reaches the FFT before its
last sample is written. With long bank holds most windows are complete by
the time their bank is free, so they go in at full rate.

Both benches also run under Verilator 5.052. In a standalone synthesis with
the slow-corner RVT cells, the feeder, a butterfly and a twiddle site each
met the 360 MHz clock by the layout estimate. That run predates streaming,
which adds two 32-bit subtractions in front of one flag register, and the
paths through the delay-line macros were not part of it.

Known limits
------------

When ``i_rd_ready`` stays low for longer than the prefill covers, the window
reaches the FFT with gaps. The bins are still right, but the symbol leaves
later. With the ingress buffer serving one read per cycle this does not
happen. The FFT processes all four lanes whatever ``ant_mask`` says.

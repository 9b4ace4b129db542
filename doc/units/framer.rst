LLR framer
==========

The framer ``ane_llr_framer`` takes the demapper's soft bits, one tone per
cycle at most, and turns them into the beats of the soft-bit output and of
the header request port. Each spatial stream has a packer and a 128-beat
FIFO. The output takes one beat from each active stream in turn, so the
decoder sees exactly the order of the interface page. Header tones have a
packer and FIFO of their own, deep enough for a whole request, so the header
port never makes the symbol buffer reader wait.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1 each
     - clock, synchronous active-low reset
   * - ``i_carrier``
     - in
     - ``carrier_t``
     - live bandwidth, for the header request length
   * - ``i_llr``
     - in
     - ``llr_rec_t``
     - soft bits of one HDR or DATA tone, ``llr[stream][bit]`` with bit 0
       the tone's first bit
   * - ``i_ctx``
     - in
     - ``ctx_table_t``
     - context table, for liveness and ``n_ss``
   * - ``i_abort``
     - in
     - ``abort_t``
     - abort broadcast
   * - ``o_pause``
     - out
     - 1
     - to the symbol buffer reader, a stream FIFO is near full
   * - ``o_llr_t*``, ``i_llr_tready``
     - out, in
     - 384, 48, 24, 1
     - soft-bit output, AXI4-Stream (interface page)
   * - ``o_hdr_t*``, ``i_hdr_tready``
     - out, in
     - 384, 48, 1, 8
     - header request, AXI4-Stream, ``o_hdr_tuser`` is the PPDU number
   * - ``o_hdr_done``, ``o_hdr_done_ppdu``
     - out
     - 1, 8
     - pulse when the last beat of a request is accepted
   * - ``o_ppdu_done``, ``o_ppdu_done_ppdu``
     - out
     - 1, 8
     - pulse when a PPDU's TLAST beat is accepted, or when an aborted PPDU
       owes nothing

Packing
-------

A tone gives ``m`` soft bits per stream (1 to 12). The packer shifts them to
its fill position and ORs them into the partial beat. Bits that land past
slot 47 start the next beat. With 1024-QAM (10 bits a tone) a tone often
straddles two beats, for example a tone at fill position 40 completes the
beat with its first 8 bits and leaves 2 bits at the start of the next one.
The last tone of a symbol closes a partial beat. If that tone also straddles
a boundary, the full beat goes out at once and the short last beat in the
next cycle. That cannot collide with another beat, since the next symbol's
first tone never completes one. Slots above the fill level are zero, so
``o_llr_tdata`` is zero outside ``o_llr_tkeep``.

A FIFO entry is 413 bits: 384 bits of soft bits, a count of valid soft bits
(1 to 48), the first-beat and last-beat flags, and the symbol's PPDU number,
``dsym``, last-symbol flag and ``n_ss - 1``. TKEEP is rebuilt from the count
at the output, and TLAST is set on the last beat of the last symbol for
stream ``n_ss - 1``.

Tones are taken only while their PPDU is live, which means its context entry
is valid, holds its number and is not aborted, and no abort for it is on
``i_abort``. A dropped tone can leave a partial beat in a packer, which the
next symbol's first tone discards.

Output order and aborts
-----------------------

A pointer walks the streams 0 to ``n_ss - 1`` and waits for the head of the
stream it points at. A head whose PPDU is no longer live is popped without
being sent, on every stream at once, so the unsent beats of an aborted PPDU
drain at one beat a cycle per stream.

The framer remembers the PPDU whose beats have started on the output and not
yet ended (the open PPDU). If that PPDU dies, the beat already on the port is
still sent, since AXI4-Stream does not allow it to be withdrawn. Then one
abort beat closes the PPDU (``abort`` set, ``tkeep`` and ``tdata`` zero,
stream 0, ``tlast`` set) and the pointer returns to stream 0. An aborted PPDU
that has no beat on the port and is not open owes nothing. The framer then
pulses ``o_ppdu_done`` for it by itself, at most once per context entry. A
TLAST accepted in the same cycle goes first, and the quiet done follows a
cycle later.

The header request works the same way, except that a request that has
started is always completed. If its PPDU dies after the first beat has been
loaded, the remaining beats are sent as zeros with the normal TKEEP and
TLAST, and the PPDU's own header beats are dropped from the FIFO. A request
is 10, 20 or 39 beats, with 32, 16 or 32 soft bits in the last one at 80,
160 or 320 MHz.

Pause threshold
---------------

Up to 270 tones can still arrive after ``o_pause`` rises, because the
tracker holds a symbol's data tones for 248 cycles while it measures and
weights the pilots, and the reader (2), detector (10), demapper (9) and the
pause register add the rest. We allow 278 (``TONES_IN_FLIGHT``). At 12 soft
bits a tone that is 70 beats per stream, rounded up. Four more beats cover
the input register, a packer's held-back beat, the output register and the
registered pause, so ``o_pause`` is high while any stream FIFO holds more
than 54 of its 128 beats (fewer than 74 free). The
header FIFO is 64 beats deep, holds one whole request and does not take part
in the pause.

Timing
------

A beat is written into its FIFO two cycles after the tone that completes it
(input register, packer register). Into an empty FIFO it bypasses the RAM,
so it is on the port four cycles after that tone when the port is free. The
output takes one beat per cycle under continuous ``i_llr_tready``. Both
output ports are registered, and ``o_pause``, ``o_hdr_done`` and
``o_ppdu_done`` are registered pulses or levels.

The four stream FIFOs are ``ane_fifo`` of 128 x 413 bits and the header
FIFO is 64 x 413 bits. The common RAM wrapper maps each of them to seven
``fakeregfile_128x64`` macros.

Assertions
----------

The framer checks that every live symbol arrives as a run of
``n_data_tones`` tones from ``first`` to ``last`` and that header tones
carry one bit. A symbol of a dead PPDU may be cut short upstream, so it is
not counted. At the output it checks the round-robin order, the first-beat
flag against a per-stream count, that each stream's beats of a symbol carry
exactly ``n_data_tones * m`` soft bits, that each PPDU starts at data symbol
0 and counts up by one, and that no beat of another PPDU comes before the
open one is closed. It also checks that no FIFO is written while full, that
both ports hold their beat stable under backpressure, and that an abort beat
has TLAST and an empty TKEEP. Each packer checks that the slots of its
partial beat past the fill level hold zero, because the merge ORs the next
tone into them.

Verification
------------

The testbench ``dv/unit/framer/tb_ane_llr_framer.sv`` plays the demapper and
the sequencer. ``gen.py`` draws 19 PPDUs (14 at 80 MHz, then 3 at 160 MHz
and 2 at 320 MHz) with random stream counts, modulations and 1 to 3 symbols,
including 4 streams of 1024-QAM and 4096-QAM, and computes the expected
beats of both ports from the packing rules of the interface page. About half
the PPDUs are aborted at a random tone, some inside the header symbol. The
testbench feeds tones with random gaps, lets them run on for up to 120 tones
after a pause, drives random TREADY on both ports with a 2500-cycle stall of
the soft-bit port and a long stretch at 15 percent, and frees context
entries on ``o_ppdu_done``.

The scoreboard accepts, for each PPDU, either all its expected beats in
order, or a prefix closed by one abort beat if the PPDU was aborted, or
nothing if it was aborted. Every field of every beat is compared. A header
request must be complete, and after an abort its remaining beats must be
zero. Every PPDU must be done exactly once, and the run must have exercised
an abort beat, a padded header, a quiet done and the pause.

.. list-table:: Results
   :header-rows: 1

   * - Target
     - Result
   * - ``make test-framer``
     - PASS, 95,439 checks, 41,760 tones, 19 PPDUs, 95,037 cycles, 4 abort
       beats, 3 padded headers

The testbench also passes when built with Verilator 5.052 (``--binary
--timing --assert``), which is the build that measures coverage.

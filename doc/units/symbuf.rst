Symbol buffer
=============

The symbol buffer holds two FFT symbols, one per bank, and reads each of
them out in tone order once the FFT has written all of its bins. The FFT
writes in bit-reversed order with the natural bin index attached, so this
memory also acts as the FFT's reorder buffer. Symbols go to the banks
alternately (0, 1, 0, 1 from reset), counting only symbols that the FFT
actually writes, which is how the feeder counts them too.

Each bank is an ``ane_ram_sp`` of 2048 words of 128 bits (four antennas of
16-bit I and Q). A bank is written only while it is free or filling and read
only once it is full, so one port per bank is enough.

Bank life cycle
---------------

.. list-table::
   :header-rows: 1

   * - State
     - Entered when
     - ``o_bank_busy``
   * - Free
     - reset, or the bank is released
     - 0
   * - Filling
     - the first bin of a symbol is written
     - 1
   * - Full
     - the bin marked ``last`` is written
     - 1

The reader takes the banks in the same alternating order. A full bank is
released in the cycle that its last tone is read. It is released at once,
unread or part read, when its symbol is dropped: the context entry of the
symbol's PPDU is not valid, holds another PPDU number or is aborted. The
check runs while the symbol waits and on every tone of the read.

Read order
----------

.. list-table::
   :header-rows: 1

   * - Kind
     - Tones, in output order
     - Bin
     - Waits for
     - Output
   * - LTF1
     - ``-k_max - 16`` to ``k_max + 16``, DC included
     - ``k mod N``
     - nothing
     - ``o_train``
   * - LTF2, MLTF1 to MLTF4
     - occupied tones ascending
     - ``(k + 16 shift) mod N``
     - the CFO verdict of the PPDU
     - ``o_train``
   * - HDR
     - pilots ascending, then data tones ascending
     - ``(k + 16 shift) mod N``
     - the verdict and ``hdr_done`` of the bank ``ppdu[0]``
     - ``o_ytone``
   * - DATA 0
     - as HDR
     - as HDR
     - the verdict and ``mimo_done`` of the bank ``ppdu[0]``
     - ``o_ytone``
   * - DATA 1 and later
     - as HDR
     - as HDR
     - the verdict
     - ``o_ytone``

The CFO verdict (``i_icfo``) is kept per context entry with its PPDU number,
and ``shift`` is its value (-1, 0 or +1). On ``o_train`` the first and last
tones of a read carry ``first`` and ``last``. On ``o_ytone`` the first pilot
carries ``first``, every pilot carries ``pilot`` and its index ``pidx``, and
the last data tone carries ``last``, so the pilots end where ``pilot`` falls.

The data tones step over pilots and the DC gap without a bubble, so a read
issues one tone per cycle. While ``i_pause`` is high no tone is issued. The
pause acts between tones, and tones already issued still come out.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock, synchronous active-low reset
   * - ``i_carrier``
     - in
     - ``carrier_t``
     - bandwidth (FFT size, ``k_max``, pilot count)
   * - ``i_fft``
     - in
     - ``fft_out_t``
     - bins in bit-reversed order, at most one per cycle
   * - ``o_bank_busy``
     - out
     - 2 bits
     - bank filling or holding an unreleased symbol
   * - ``i_ctx``
     - in
     - ``ctx_table_t``
     - drop check
   * - ``i_icfo``
     - in
     - ``icfo_t``
     - integer CFO verdict per PPDU
   * - ``i_wflag``
     - in
     - ``wflag_t``
     - weight-pass flags per bank
   * - ``i_pause``
     - in
     - logic
     - hold the read between tones
   * - ``o_train``
     - out
     - ``train_t``
     - LTF1, LTF2 and MLTF tones to the estimator
   * - ``o_ytone``
     - out
     - ``ytone_t``
     - HDR and DATA tones to the detector

Timing
------

A tone appears on the output two cycles after it is issued (RAM read, then
output register). A read starts in the cycle after its bank is full and its
gate is open, and issues its first tone one cycle later. The reader does not
yet start the next symbol's pilots while the current data tones finish, so
two reads never overlap.

Assertions
----------

``a_no_overwrite`` fires when a bin is written into a full bank, which is
the never-overwrite rule. Further assertions check that only a full bank is
read, that no bank is written and read in one cycle, that bins lie inside
the FFT size, and that no tone is issued during a pause.

Verification
------------

``make test-symbuf`` runs ``tb_ane_symbuf`` with a behavioral FFT writer that
writes each symbol in bit-reversed order with random gaps, waiting for the
bank to be free as the feeder does. Models of the estimator and the weight
former give the CFO verdict after each LTF1 read and the weight flags after
the LTF2 and MLTF4 reads, each after a random delay, and ``i_pause`` toggles
at random. The run covers nine PPDUs at 512, 1024 and 2048 points with
shifts of -1, 0 and +1, two of them aborted part way. The NumPy script
writes the expected read order from the specification, and the testbench
checks every tone's order, flags and data (each bin carries a hash of its
symbol and bin), that no symbol is read before its gate opens, and that the
aborted PPDUs only lose tones. The last run read 67875 tones with 407250
checks and passed, with the never-overwrite assertion active throughout.

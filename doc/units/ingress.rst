Ingress buffer
==============

The ingress buffer takes the four-antenna sample stream, counts every
sample from reset, and keeps the last 4096 samples in a circular buffer for
the feeder. It also passes each sample on to the sync units as a live
sample, warns when the feeder falls so far behind that a sample it needs is
about to be overwritten, and measures the input power for the RSSI and for
signal-loss detection. The RTL is ``rtl/ingress/ane_ingress.sv`` and
``rtl/ingress/ane_ingress_power.sv``, listed in ``rtl/ingress.f``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - logic
     - clock, synchronous active-low reset
   * - ``i_carrier``
     - ``carrier_t``
     - live bandwidth (sets N) and active-antenna mask
   * - ``i_s_tvalid``, ``i_s_tdata``, ``o_s_tready``
     - logic, 96 bits, logic
     - sample input, antenna ``a`` at ``[24a +: 24]`` with I in the upper
       12 bits; ``o_s_tready`` is ``i_rst_n``
   * - ``o_live``
     - ``live_t``
     - every accepted sample with its count, one cycle after acceptance
   * - ``o_wr_cnt``
     - 32 bits
     - count of the first sample not yet readable
   * - ``i_rd_valid``, ``i_rd_cnt``, ``o_rd_ready``
     - logic, 32 bits, logic
     - feeder read request
   * - ``o_rd_data_valid``, ``o_rd_data``
     - logic, ``ant12_t``
     - read data, ``INGRESS_RD_LAT`` (3) cycles after the request was
       accepted, in order
   * - ``i_keep_valid``, ``i_keep_cnt``
     - logic, 32 bits
     - oldest sample that the feeder still needs
   * - ``i_wait_valid``, ``i_wait_cnt``
     - logic, 32 bits
     - oldest sample of the PPDU that waits to be fed
   * - ``o_overflow``, ``o_overflow_wait``
     - logic
     - one-cycle pulses, see Overflow
   * - ``i_rssi_latch``, ``o_rssi_valid``, ``o_rssi``
     - logic, logic, 32 bits
     - RSSI latch and result
   * - ``i_loss_arm``, ``i_loss_shift``, ``o_sig_loss``
     - logic, 4 bits, logic
     - signal-loss check, see Power

Counts are sample indices since reset, modulo 2^32. Every comparison of
two counts uses their difference as a signed 32-bit number.

Storage and write path
----------------------

The buffer holds two samples in each 192-bit word, the even count in the
lower half, so it is a 2048 x 192 ``ane_ram_sp`` (five
``fakeram7_2048x39``). An even sample waits in a register for its odd
partner, and the pair then goes to a four-word write queue. A write takes
the RAM port in any cycle without a read, and ``o_wr_cnt`` advances by two
with each write. It is therefore always even and trails the count of
accepted samples by the unpaired sample and the queued words, by at most
10 samples. Because the input never stops while the receiver runs, the
unpaired sample always finds its partner.

Read path
---------

A read is accepted when ``i_rd_valid`` and ``o_rd_ready`` are both high.
In the next cycle the word of ``i_rd_cnt`` is read from the RAM, unless it
is the word of the previous request, which is then taken from a holding
register. One cycle later the half is selected, and the sample leaves on
``o_rd_data`` in the third cycle after acceptance. Consecutive counts
therefore need the RAM every other cycle, and the cycles in between are
free for writes. Only a window that starts on an odd count reads two words
back to back.

``o_rd_ready`` is registered. It is low in the cycle after one in which
the write queue ends up holding two or more words, which gives the queue a
free RAM cycle before it can fill. With the input at 8/9 and the feeder
reading windows of 512 samples with skips of 32 or 33, 99.9 % of the read
requests were accepted in the first cycle. With windows of only three
samples, each starting on either half of a word, the share fell to 93 %.

A read is legal when ``1 <= o_wr_cnt - i_rd_cnt <= 4094`` in the cycle of
acceptance. Anything else is a feeder error, which an assertion reports.

Overflow
--------

Let ``A`` be the number of samples accepted before the current cycle. In
every cycle in which ``i_keep_valid`` is high we compare
``D = A - i_keep_cnt`` with ``4096 - 16``. ``o_overflow`` is high for one
cycle, two cycles after the first cycle in which ``D >= 4080`` holds while
``i_keep_valid`` is high, and it is not raised again while that holds.
``o_overflow_wait`` follows the same rule with ``i_wait_valid`` and
``i_wait_cnt``. The 16 samples of margin cover the two cycles of the check
and reads in flight, because the kept sample is overwritten only when
sample ``i_keep_cnt + 4096`` or its partner has been written.

Power
-----

Each live sample's power is ``re^2 + im^2`` summed over the antennas set in
``i_carrier.ant_mask``, 26 bits after three pipeline stages. The powers
are summed in sub-blocks of N/8 samples (64, 128 or 256), counted from
reset or from the last change of ``i_carrier``, and the last eight
complete sub-blocks form a running window of N samples. A sub-block joins
the window in the sixth cycle after its last sample was accepted.

``i_rssi_latch`` copies ``floor(window / N)`` into ``o_rssi`` (26 bits,
zero-extended), and ``o_rssi_valid`` is high in the next cycle. ``o_rssi``
holds until the next latch.

While ``i_loss_arm`` is high, an RSSI has been latched and the window holds
eight sub-blocks, each new window is compared with the RSSI. If
``floor(window / N) < o_rssi >> i_loss_shift``, ``o_sig_loss`` is high for
one cycle, eight cycles after the last sample of the sub-block was
accepted. After a pulse it stays low until ``i_loss_arm`` has been low.

A change of ``i_carrier`` clears the window and the sub-block count, and
the loss check then waits for a new RSSI latch (``o_rssi`` keeps its old
value until then). A sample is counted under the carrier that
``i_carrier`` shows in the cycle in which the sample is accepted, and
older samples still in the power pipeline are dropped. An assertion
checks that the running window sum equals the sum of its eight sub-blocks
in every cycle without a pending window update, across carrier changes
too.

.. list-table:: Word lengths
   :header-rows: 1

   * - Quantity
     - Bits
   * - power of one antenna
     - 24
   * - power over the antennas
     - 26
   * - sub-block sum
     - 34
   * - window sum
     - 37

Verification
------------

``make test-ingress`` runs ``dv/unit/ingress`` four times, with the design
started from a random register state. Two runs keep the carrier at 80 MHz
(N = 512) and at 320 MHz (N = 2048). The other two change it from 80 to
160 MHz and from 320 to 80 MHz before sample 7000, while samples arrive at
8/9, so the first RSSI is taken under the old carrier and the second
RSSI and the signal loss under the new one. For each run ``gen.py`` writes
28,000 samples with antennas 0, 2 and 3 active. They hold noise, a packet 26 dB stronger from sample 6000 to
16000, and noise again. The
masked antenna carries a strong signal throughout, so a masking fault
shows in the power. The NumPy model gives the RSSI at two latch points and
the sub-block boundary where the signal loss must fire. The testbench
sends samples at 4/9, 8/9, 2/9 and again 8/9 of the cycles, in random
positions within each frame of nine. A feeder starts 3500 samples behind
the input and reads windows of 512 samples with skips of 32 or 33, with
random idle cycles in the slow segment.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - live samples
     - every sample in order with its count and data
   * - ``o_wr_cnt``
     - even, never decreasing, at most 10 behind the accepted count
   * - reads
     - data of every read equals the sample sent, exactly 3 cycles after
       acceptance
   * - read rate
     - at least 99 % of requests accepted while the input runs at 8/9
   * - RSSI
     - equal to the golden value at both latches
   * - signal loss
     - one pulse, within 16 samples after the golden boundary
   * - overflow
     - with the feeder stopped, one ``o_overflow`` and one
       ``o_overflow_wait`` pulse, each within 3 samples of the rule above

.. list-table:: Results
   :header-rows: 1

   * - Target or run
     - Result
   * - ``make test-ingress``
     - PASS, 45,413 checks in each of the four runs, 99.9 % of reads
       accepted at 8/9 input
   * - the same testbench under Verilator 5.052 (80 MHz)
     - PASS, every line of both modules covered
   * - lint (Verilator ``-Wall``, slang ``-Weverything``)
     - clean apart from the package's unused parameters
   * - synthesis at the ASAP7 slow corner, RVT, 2778 ps
     - met by the layout estimate, 7,912 cells, the five RAM macros
       included

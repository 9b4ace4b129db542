Ingress buffer
==============

The ingress buffer takes the four-antenna sample stream, counts every
sample from reset, and keeps the last 4096 samples in a circular buffer for
the feeder, which reads them two at a time, x[n] and x[n + N/2] of a window. It also passes each sample on to the sync units as a live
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
       12 bits, ``o_s_tready`` low in reset and in the first cycle after it
   * - ``o_live``
     - ``live_t``
     - every accepted sample with its count, one cycle after acceptance
   * - ``o_wr_cnt``
     - 32 bits
     - count of the first sample not yet readable
   * - ``i_rd_valid``, ``i_rd_cnt``, ``o_rd_ready``
     - logic, 32 bits, logic
     - pair read request for the samples at ``i_rd_cnt`` and
       ``i_rd_cnt + N/2``, ``o_rd_ready`` high outside reset
   * - ``o_rd_data_valid``, ``o_rd_data``
     - logic, ``ant12_pair_t``
     - read data, ``[0]`` the sample at ``i_rd_cnt`` and ``[1]`` the one
       N/2 later, ``INGRESS_RD_LAT`` (3) cycles after the request was
       accepted, in order
   * - ``i_keep_valid``, ``i_keep_cnt``
     - logic, 32 bits
     - oldest sample that the feeder still needs
   * - ``i_wait_valid``, ``i_wait_cnt``
     - logic, 32 bits
     - oldest sample of the PPDU that waits to be fed, or the first sample
       of an MLTF4 window held at the header gate
   * - ``o_overflow``, ``o_overflow_wait``
     - logic
     - one-cycle pulses, see Overflow
   * - ``i_rssi_latch``, ``o_rssi_valid``, ``o_rssi``
     - logic, logic, 32 bits
     - RSSI latch and result
   * - ``i_loss_arm``, ``i_loss_shift``
     - logic, 4 bits
     - signal-loss check enable and limit, see Power
   * - ``o_loss_check``, ``o_loss_cnt``, ``o_sig_loss``
     - logic, 32 bits, logic
     - one window compared, the count of its last sample, and the window
       below the limit, see Power

Counts are sample indices since reset, modulo 2^32. Every comparison of
two counts uses their difference as a signed 32-bit number.

Storage and write path
----------------------

The buffer is split into two halves of 2048 x 96 bits, each an
``ane_ram_1r1w`` (32 ``fakeregfile_128x64`` macros). Bit log2(N/2) of a
sample's 12-bit slot (bit 8, 9 or 10 at 512, 1024 or 2048 points) picks the
half, and the other 11 bits are the address in it. Adding N/2 to a count
always flips that bit, so the two samples of a pair sit in different
halves, and each half sees at most one read and one write per cycle. For
example at 512 points sample 300 goes to half 1 at address 44 and its
partner 556 to half 0 at address 300.

A sample is written one cycle after it is accepted, from the register that
also drives ``o_live``, and ``o_wr_cnt`` counts the writes. It therefore
trails the count of accepted samples by at most one.

The split follows the live N, so a change of ``i_carrier`` scrambles the
samples already in the buffer. This is harmless because carrier settings
are committed only with no PPDU in flight or waiting, and the packet
detector restarts its averages then, so no window reaches back before the
change.

Read path
---------

A pair read is accepted when ``i_rd_valid`` is high, because ``o_rd_ready``
is high in every cycle outside reset. It comes from a flop, so it is low in
reset and in the first cycle after it. In the next cycle the slot of the
second sample is formed by a 12-bit add of N/2, both halves are read, one
sample each, and one cycle later the two words are put back into pair
order. The pair leaves on ``o_rd_data`` in the third cycle after
acceptance, so the feeder can take one pair per cycle while the input
writes on 8 cycles of 9.

A read is legal when ``1 <= o_wr_cnt - (i_rd_cnt + N/2)`` and
``o_wr_cnt - i_rd_cnt <= 4094`` in the cycle of acceptance. Anything else
is a feeder error, which an assertion reports.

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
sample ``i_keep_cnt + 4096`` has been written. The feeder keeps the first
sample of its next pair, which is the oldest sample it still needs.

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
eight sub-blocks, each new window is compared with the RSSI. The compare
pulses ``o_loss_check`` for one cycle, eight cycles after the last sample
of the sub-block was accepted, with that sample's count on ``o_loss_cnt``.
``o_sig_loss`` is high in the same cycle if
``floor(window / N) < o_rssi >> i_loss_shift``. Every window below the
limit pulses, because the sequencer decides which windows count (the
specification skips those with more than N/4 samples in training
symbols). The count travels with
the power through the pipeline, so it names the window's last sample
exactly whatever the input rate.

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
28,000 samples with antennas 0, 2 and 3 active. They hold noise, a packet
26 dB stronger from sample 6000 to 16000, and noise again. The masked
antenna carries a strong signal throughout, so a masking fault shows in the
power. The NumPy model gives the RSSI at two latch points and the sub-block
boundary where the signal loss must fire. The testbench sends samples at
4/9, 8/9, 2/9 and again 8/9 of the cycles, in random positions within each
frame of nine.

A feeder model reads windows of N samples as N/2 pairs, with skips of 32 or
33 samples between windows, and issues each pair as soon as its second
sample is written, with random idle cycles in the slow segment. It starts
3500 samples behind the input, or in the runs with a carrier change 3000
samples behind the first sample under the new carrier, so that it reads one
pair per cycle from a full buffer while the input writes, and catches up
with the input later. The runs cover pair reads at 512, 1024 and
2048 points.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - live samples
     - every sample in order with its count and data
   * - ``o_wr_cnt``
     - never decreasing, at most 1 behind the accepted count
   * - reads
     - both samples of every pair equal the samples sent at ``i_rd_cnt``
       and ``i_rd_cnt + N/2``, exactly 3 cycles after acceptance
   * - read rate
     - ``o_rd_ready`` high in every cycle outside reset, so every pair
       request is accepted at once, also while the feeder is behind
   * - RSSI
     - equal to the golden value at both latches
   * - window compares
     - each ``o_loss_cnt`` N/8 samples after the previous one under the
       same carrier
   * - signal loss
     - the first pulse within 16 samples after the golden boundary, with
       ``o_loss_cnt`` on the window's last sample, every pulse with a
       compare, and more pulses on the noise that follows
   * - overflow
     - with the feeder stopped, one ``o_overflow`` and one
       ``o_overflow_wait`` pulse, each within 3 samples of the rule above

.. list-table:: Results
   :header-rows: 1

   * - Run (``make test-ingress``)
     - Checks
     - Pairs read
     - Cycles with a pair read and a write
   * - 80 MHz
     - 37,183
     - 8,704
     - 5,590
   * - 320 MHz
     - 37,140
     - 9,022
     - 5,841
   * - 80 to 160 MHz
     - 35,407
     - 7,168
     - 4,086
   * - 320 to 80 MHz
     - 35,439
     - 6,958
     - 4,049

Every run passes, under the simulator and under Verilator 5.052, where the
four runs cover every branch of ``ane_ingress``. Lint (Verilator ``-Wall``, slang ``-Weverything``) is
clean apart from the packages' unused parameters. The two-half buffer is
synthesized with the whole block (``make synth``) and laid out on its own
(``make pnr``); the implementation page gives its figures.

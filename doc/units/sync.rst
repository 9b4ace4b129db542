Packet detector and fine timing
===============================

The sync units find a PPDU in the live sample stream and measure where it
starts and how far its carrier is off. The packet detector watches the STF
and reports a detection with a coarse CFO. Fine timing then searches the LTF
for its correlation peak, confirms it by the second LTF copy and reports
``T0`` (the first sample of the first LTF copy on the earliest path) and the
total CFO, or a false alarm. Both units see every live sample (``live_t``
from the ingress buffer) and keep no sample memory beyond their own delay
lines, so neither ever stalls the input. ``rtl/sync/sync.f`` lists the eight
files after the shared package and the common blocks. The fine-timing search
is the sliding cross-correlation with CORDIC magnitude of *An FPGA 1Gbps
Wireless Baseband MIMO Transceiver* (section IV, receiver architecture, time
synchronizer), made adders-only by a quantized reference.

Packet detector
---------------

Each live sample ``x[n]`` of the active antennas is multiplied by the
conjugate of the sample ``L = N/16`` earlier (one STF period), and the
products are summed over the antennas. Running sums over the last ``L``
samples give

``C[n] = sum over the last L samples and the active antennas of x[k] conj(x[k - L])``

``P[n] = sum over the same samples and antennas of |x[k]|^2``

Two delay lines of ``L`` words (at most 128) hold the samples for the lag and
the terms that leave the running sums. They sit behind the 1R1W RAM wrapper
on register-file macros, which do not define the word read from an address
written in the same cycle. Each line therefore reads one entry ahead of its
write pointer. With every sample the line writes entry ``k`` and reads entry
``k + 1`` (modulo ``L``), which holds the word the next sample needs. The
macros do not promise to hold a read word either, and at 80 MHz the next
sample comes four or five cycles later. To avoid relying on the macro, each
line copies the word into a register in the cycle after the read. The next
sample takes the read data when it comes in that cycle and the copy
otherwise, and a register takes the word beside it, so the latency is the
same as with a read of the written address. ``a_lag_read_ahead`` and
``a_window_read_ahead`` check that the two addresses differ in every cycle
that writes. ``a_lag_word`` and ``a_window_word`` compare every word a line
returns with the sample or term ``L`` entries back in a ring of the last 128
that only the simulation keeps. The sums are exact integers and never drift.

A vectoring CORDIC takes ``C >> 8`` and gives ``|C|`` and its angle. A sample
qualifies when ``|C| * 2^16 >= THRESH * P`` and ``P >= 64 L``, so ``THRESH``
is the metric ``|C| / P`` in Q16 (``0x8000`` is 0.5). The power floor is a
mean power of 64 per sample (about -48 dBFS on one antenna, 18 dB below the
lowest input level). Without it, the gaps between PPDUs at the lowest input
level and high SNR quantize to nearly all zeros, where ``C`` and ``P`` are
both zero and every sample qualified, so the detector fired in the gap and
fine timing searched before the STF. On the STF the metric sits near
``SNR / (1 + SNR)``, and on noise it scatters around ``1 / sqrt(L * antennas)``.
No sample qualifies until ``2L`` samples have passed since the last restart,
because the sums are incomplete before that.

A run of qualifying samples is counted, and the detector reports the first
sample at which the run already holds ``PLATEAU * N/128`` samples, provided
``i_arm`` is high. Only one detection is reported per run. The run, and with
it the right to report again, ends at the first sample that does not qualify.
A run that has not fired is cleared in every cycle in which ``i_arm`` is
low, so it holds only samples judged while armed. A sample is judged 28
cycles after it is presented on ``i_live``, one cycle before its detection
would leave. Without the clear, an arm that came near the end of an STF found
a run that was already past the plateau and fired at once, on a sample whose
lag correlation reached into the LTF guard, with a CFO taken there. Every
rearm reaches the detector through ``i_arm``, so the clear covers the
rearm after a false alarm, an abort, a PPDU's end or a commit alike. A run
that has fired keeps counting while disarmed, because fine timing needs its
end. ``a_run_clear_while_disarmed`` checks the clear.
With the recommended 24 the run must last three STF periods, so a detection
typically comes about 4.5 STF periods into the STF.

The detector also reports where the detecting run ends, with a pulse on
``o_run_end`` and the count of the first sample that no longer qualifies on
``o_run_end_cnt``. Runs without a detection, and a run cut short by a
restart, report no end. On the STF the metric stays above the threshold to
the end of the STF and falls below 1/2 once half of the last ``L`` products
pair a guard sample with an STF sample, so on a single path the run ends
about ``N/32`` samples after the STF. Fine timing uses this count to skip
the LTF guard.

With each detection the detector also gives ``P`` of the detecting sample
on ``o_det_power``, the same sum that the sample's threshold compare used.
It is carried through the compare stages beside the count and leaves
together with ``o_det``, and its value is defined only in that cycle. Fine
timing holds it for its level test.

The coarse CFO comes from the angle of ``C`` on the detecting sample. The
angle is the phase advance over ``L`` samples, so the NCO step is
``angle * 2^16 / L``, a left shift by 11, 10 or 9 at 80, 160 and 320 MHz.
It is unambiguous within 8 tones (1.25 MHz) and wraps by 16 tones beyond that, as
the specification expects.

``i_restart`` clears the sums, the delay line pointers and the run. The
sample presented on ``i_live`` in the same cycle as the pulse is the first
one of the new averages, and the samples before it that are still in the
pipeline are dropped. A change of ``i_carrier.bw`` does the same by itself
in the cycle it is seen, so a restart pulse that comes a cycle later does no
harm.

.. list-table:: ``ane_pkt_det`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock, synchronous active-low reset
   * - ``i_carrier``
     - in
     - ``carrier_t``
     - live bandwidth and antenna mask
   * - ``i_live``
     - in
     - ``live_t``
     - live samples with their absolute count
   * - ``i_arm``
     - in
     - logic
     - level, a detection may be reported and a run may count
   * - ``i_restart``
     - in
     - logic
     - pulse, restart the averages
   * - ``i_thresh``
     - in
     - [15:0]
     - metric threshold, Q16 of ``|C| / P``
   * - ``i_plateau``
     - in
     - [7:0]
     - plateau length in units of N/128 samples
   * - ``o_det``
     - out
     - ``det_t``
     - one-cycle valid, count of the detecting sample, coarse CFO
   * - ``o_det_power``
     - out
     - [32:0]
     - ``P`` of the detecting sample, valid with ``o_det``
   * - ``o_run_end``
     - out
     - logic
     - pulse, the detecting run has ended
   * - ``o_run_end_cnt``
     - out
     - [31:0]
     - count of the first sample after the run, valid with ``o_run_end``

The detection leaves 29 cycles after the detecting sample is presented on
``i_live``, and the run end 29 cycles after the first sample that does not
qualify. ``a_det_latency`` and ``a_run_end_latency`` compare the count of
each with that of the live sample 29 cycles earlier.

Fine timing
-----------

Each antenna runs two sliding correlations over one tap line of 256
samples, against two references quantized to the signs of their I and Q
parts: the primary one holds LTF samples 0 to 255, and the second one LTF
samples N/8 to N/8 + 255. A tap then only adds or subtracts the I and Q
parts of its sample, and a five-stage adder tree per reference sums the 256
taps (pairs, then groups of four, four and four, then the last pair). The
22-bit sum is divided by 4 to 20 bits. A vectoring CORDIC per antenna and
reference gives the magnitude, and the magnitudes of the active antennas add
up to the timing metric ``m[s]`` and the second metric ``m2[s]``, both
labelled with the first sample ``s`` of the primary correlation window. The
second metric of a label is therefore complete N/8 samples after the primary
one. The metric peaks at ``s = T0`` on a single path.

A reference of 256 samples spans four turns of the largest CFO at 80 MHz, so
it is turned by the coarse CFO before it is quantized. At each detection
``ane_ltf_ref`` forms

``phi[j] = theta[j] + j * step``

for ``j = 0 .. 255``, where ``theta`` is the phase of LTF sample ``j``
(primary) or ``N/8 + j`` (second) in 2^-8 turn (``ane_ltf_ref_rom.sv``,
written by ``rtl/sync/gen_ltf_ref.py`` from the air interface page, and
rounded within the sample's own quadrant) and ``step`` is the top 14 bits of
the coarse CFO, in 2^-14 turn. Both references take the same ``j * step``,
so tap ``j`` of each turns by the same phase. The
quadrant of ``phi[j]`` gives the two signs of tap ``j``. Sixteen multiples
of ``step`` are formed once and shared by all taps (``j * step`` is the
multiple ``j / 16`` shifted left by four plus the multiple ``j mod 16``), so
every tap costs one three-input add of 14 bits. The truncated step leaves at
most 1/64 turn of error at the last tap. The new taps are in place three cycles
after the detection. The first window of the search ends 255 samples after
the detecting sample, and the detection itself leaves the packet detector 29
cycles after that sample, so the taps are ready in time at any sample rate up
to one per cycle.

Near the CFO wrap the coarse value can be 16 tones off (see the packet
detector), and a reference turned by it would cancel. When ``step`` lies
more than 7 tones from zero we therefore also correlate against the other
side of the wrap, the coarse CFO minus 16 tones when it is positive and plus
16 tones when it is negative. The second hypothesis shares the tap line and
the first two tree stages. 16 tones turn the reference by exactly one
quarter turn every ``N/64`` samples (8, 16 or 32), so the tail of a second
tree turns each group of eight taps by the whole quarters of its group of
``N/64`` samples (a swap of I and Q and a negation) before summing. Within a
group the reference is not turned further, which costs about 10 % of the
peak of this hypothesis at 80 MHz. Each reference's tree has such a tail,
held at zero while the hypothesis is off, and further CORDICs give the
metrics ``m'[s]`` and ``m2'[s]`` of that hypothesis.

As an example, at 80 MHz a coarse CFO of +7.9 tones (+1.23 MHz) turns the
reference by 7.9 tones and enables the second hypothesis at -8.1 tones,
whose 32 groups of eight taps turn by 0, 1, 2, 3, 0, 1, ... quarters
from the oldest on. If the true CFO was -8.1 tones, ``m`` sees only
sidelobes and ``m'`` peaks at about 0.9 of a full peak.

The specification (symbol timing) gives the sidelobes of the two
references and of their lesser on a clean single path, which is why the
energy rule takes the lesser. It also gives the reasons for the rule's
dense runs, which drop a clipped square unless the clipped squares of the
N/64 labels around it add up to a share of a floor per label (16, 8, 5 and
3 32nds for one to four active antennas), and for its choice of the latest
window start within 31/32 of the largest energy at 80 and 160 MHz and
within 15/16 at 320 MHz. A shorter reference does much
worse at 2048
points. There the LTF sequence repeats about every 511 tones, so the symbol is nearly periodic in short
stretches, and 128 samples leave sidelobes of 0.36 and 0.27 of the peak 64
and 32 labels before it, as strong as a real path at a third of the power.
The largest sidelobe of the 256-sample reference there sits two labels from
the peak.

After a detection we search the window of ``WINDOW * N/64`` labels that
starts at the detection count. When the detector's run end ``e`` arrives and
``e + 3N/32`` lies before the end of the window, the window restarts there.
The peaks found so far are dropped, which loses nothing, because the labels
trail the live samples by 255 samples and about 20 cycles, while the run end
leaves the detector 29 cycles after sample ``e``, so no label at or after
the new start has been searched yet. A run end beyond the window, or none at
all, leaves the window at the detection. The largest metric of each
hypothesis in the whole window is its peak, and we follow the hypothesis
with the larger peak (the coarse one on a tie). Its peak is ``p``, and from
here on ``m`` is the metric of that hypothesis. The peak is confirmed if
``m[p + N]`` lies between 1/2 and 2 times ``m[p]`` (``2 m[p + N] >= m[p]``
and ``m[p + N] <= 2 m[p]``), the peak passes the level test of the
specification,

``q1[p] * 2^(2 sh) * N >= 512 * A * P``

and it stands at twice the floor, ``q1[p] >= 2 F``. ``P`` is the detector's
power sum on the detecting sample, ``A`` the number of active antennas,
``sh`` is the shift of the energy rule below, and ``q1`` and ``F`` are the
square of the primary metric alone and its floor. Otherwise
the verdict is a false alarm, and so is a window that ends without any
metric above zero. The level test asks the peak for the power that the STF
had. After a lone STF the search finds only the metric of noise, far below
the test. The level test looks at the peak alone, so a channel of many
equal paths, whose peak holds a small share of the energy, is judged like a
short one. The floor test catches what the level test lets through, a flat
metric such as that of a continuous tone, whose peak stands barely above
its mean however strong the tone is. At ``2 F`` it is low enough that the
LTF on any channel within the limits passes it (specification, Symbol
timing).

While the window is open, the choice (the followed hypothesis and its peak)
can still move. It moves only on a new record, and a new record lies on the
label being searched, so every label that the final ``p`` needs comes after
the label at which ``p`` became the choice. These are ``p + N`` for the
confirmation and the fine CFO, ``p + N/4`` to ``p + 3N/4 - 1`` for the floors
and ``p + N - W + 1 - M/2`` to ``p + N + N/16 + W + M/2 - 2`` for the energy
rule (``M = N/64``), whose second metrics arrive N/8 labels later. Nothing
seen before the present choice is ever needed, so the search only keeps
what the present choice has seen so far, and starts afresh each time the
choice moves:

* at the label ``p + N`` it takes ``m[p + N]``, the confirmation and the
  correlations, even inside the window, unless a record on that label moves
  the choice there,
* when the energy rule finishes on ``p + N + N/16 + W + M/2 - 2`` it takes
  ``T0``, again even inside the window,
* a move of the choice drops both.

The first label past the window ends the search. If the second label has
been taken by then, the confirmation is decided there, and otherwise on the
label ``p + N`` when it comes, where no record can move the choice any more.
A record of the other hypothesis that leaves the choice as it was changes
nothing. ``a_second_label_not_passed`` fires if a label passes ``p + N``
before it has been taken, so a search never waits for a label that has
already gone by.

A result of the energy rule comes with the label of the peak that it
belongs to, and only a result for the present peak is taken. This matters
when the choice moves just after the rule's last label, because the result
of the old peak then leaves the energy pipe a few cycles after the move.
``a_solve_on_present_choice`` records the peak label of every result that
is taken and checks, while the fine CFO is solved, that ``T0`` came from a
result of this search whose peak label is that of the present choice.

``T0`` follows the specification's energy rule. From each new peak on,
both metrics go through a pipe that shifts them by ``sh`` (from the bit
length of the peak) and saturates them to 16 bits. The scaled primary
metric waits N/8 labels in a store of 256 words of 16 bits (flops behind
the RAM wrapper) for the second metric of the same label, and the lesser
of the two is squared in a multiplier of its own stage, which gives ``q``.
The primary's own square ``q1`` serves the tests of the peak. Accumulators
sum ``q1`` and ``q`` over the N/2 labels from ``p + N/4`` on, and their top
bits (a shift by ``log2 N - 1``) give the floors ``F`` and ``Fm``. The clip
level ``c`` is the larger of ``2 Fm`` and ``q[p] / 16``, and the run level
is ``D(A) M Fm``, formed beside it. The share ``D(A)`` (16, 8, 5 or 3 for
one to four active antennas) is a shift of ``Fm`` and at most one add,
chosen by the active antenna count of the search, and a shift by ``log2 M``
follows. The floors are complete at the label ``p + 3N/4 - 1``, 12, 23 and
44 labels before the span of the rule at 80, 160 and 320 MHz, and
``a_floor_before_energy`` checks that the floor of the present peak is
complete, and the clip and the run level have settled, when the first label
of its span enters the energy pipe. ``a_run_share_ants`` checks there that
the count lies between one and four. A move of the choice clears the
accumulators and recomputes ``sh``, and nothing is lost, because the floor
span starts N/4 labels after the new peak.

From the label ``p + N - W + 1 - M/2`` on, ``r = max(q - c, 0)`` enters a
line of the last 32 values of ``r`` (flops, shifted once per label) and a
running sum ``G`` of the last ``M``, which drops the value ``M`` labels
back. When ``r`` of label ``j`` enters, ``G`` is complete for the label
``k = j - M/2 + 1``, whose ``r`` the line holds ``M/2 - 1`` places back. One
stage later ``32 G >= D(A) M Fm`` is compared, and ``r[k]`` is kept where it
holds and set to zero otherwise. The taps for ``M`` of 8, 16 and 32 are
chosen by the carrier. ``a_run_drops_m_back`` and ``a_window_takes_centre``
follow the labels along a copy of the line in simulation code and check
that both taps give the labels they should.

From the label ``k = p + N - W + 1`` on, the kept values enter a second
running sum that holds the last ``W`` of them. The value that leaves the sum
comes from a ring of 256 words of 64 bits, two labels to a word, in two
``fakeregfile_128x64`` tiles behind the RAM wrapper. The ring is read four
stages ahead of its write, for a label ``W`` back, so a read never meets a
write of its word (``a_ring_no_collision``). From ``k = p + N`` to
``p + N + N/16 + W - 1`` each sum is the window energy
``E[s]`` of one start ``s``, oldest first, for the starts ``p - W + 1`` to
``p + N/16``. We keep the largest sum ``Emax`` and the candidate start. A
sum above ``Emax`` becomes the new ``Emax`` and its start the candidate,
and any other sum with ``32 E >= 31 Emax`` (``32 E >= 30 Emax`` at 320 MHz,
the rule's 15/16) also moves the candidate to its
start. Because later starts always win, the last candidate is the latest
start that holds the share of the final ``Emax``, exactly as the rule asks,
without storing the sums. ``31 Emax`` (or ``30 Emax``) is kept in a register
next to ``Emax``, so the compare is one subtraction. The line and the sums
hold the right labels only if every label of the span enters once and in
order. ``a_run_starts_at_first`` and ``a_sum_starts_at_first`` check the
first label into each sum after a peak, ``p + N - W + 1 - M/2`` and
``p + N - W + 1``, and ``a_run_labels_in_order`` and
``a_sum_labels_in_order`` that each later one is the one after the last.

Both tests of the peak are made beside ``q1[p]`` in ``ane_fine_energy``.
``ane_fine_timing`` takes ``P`` on ``i_det_power`` with the detection and
holds it, together with the number of active antennas, until the verdict,
and ``ane_fine_energy`` forms ``A * P`` from the two. ``N`` is 512 or more,
so we divide both sides by 512 and shift ``q1[p]`` left by
``2 sh + log2 N - 9`` (0 to 16 bits), which is still exact. The ``sh`` of
``q1[p]`` follows it down the multiplier pipe, the shift and the compare
take a register stage each, and the verdict has settled five cycles after a
new peak. The search reads it at ``p + N``, at least N labels after the peak, so
the test costs the verdict no time. ``a_level_of_present_peak`` works the
test out in full from the present peak at every second label the search
takes and compares the result with the verdict.

The floor test compares ``q1[p]`` with ``2 F``, the primary metric's floor
shifted left by one, in a register stage of its own. ``F`` is below ``2^32``
because it is the mean of N/2 squares of 16-bit values, so ``2 F`` takes 33
bits and the compare is exact. The verdict has settled five cycles after
the label ``p + 3N/4 - 1`` reaches ``ane_fine_energy``, N/4 labels before
the search reads it at ``p + N``. ``a_floor_of_present_peak`` sums ``q1``
over the floor span once more in simulation code, from the chosen metric
that the search sees after the present choice. At every second label taken
it checks that the sum holds N/2 labels and that the verdict is
``q1[p] >= 2 F`` worked out from it.

.. list-table:: Energy window
   :header-rows: 1

   * - Carrier
     - ``W`` (labels)
     - Floor span
     - Last label of the rule
     - Its second metric arrives with label
   * - 80 MHz
     - 114
     - ``p + 128 .. p + 383``
     - ``p + 660``
     - ``p + 724``
   * - 160 MHz
     - 227
     - ``p + 256 .. p + 767``
     - ``p + 1321``
     - ``p + 1449``
   * - 320 MHz
     - 454
     - ``p + 512 .. p + 1535``
     - ``p + 2644``
     - ``p + 2900``

The restart after the run end is there for the guard. The guard repeats the
end of the LTF, so a correlator sidelobe in the guard is confirmed N samples
later just like a true peak, and a channel that spreads the main peak can
lift such a sidelobe above it. With the 64-sample reference used before,
this put ``T0`` 326 samples early on one PPDU of
``make test-top_one_symbol_320``. Since ``T0`` lies ``N/4`` after the end of
the STF and the run ends about ``N/32`` after it, the search now starts
about ``N/8`` before ``T0`` (64, 128 and 256 samples at 80, 160 and 320
MHz). The margin of ``3N/32`` (48, 96 and 192 samples) keeps the start ahead
of the first path as long as the run ends no more than ``3N/32`` after the
STF, which leaves 32, 64 and 128 samples for delay spread. Noise lowers the
metric, so it tends to end the run earlier, which moves the start away from
``T0``. We ran the golden model on the stimulus of 16 top-level cases, each
with its own seed and three more (148 PPDUs), with the 64-sample reference.
The run ended 102 to 116, 218 to 227 and 439 to 451 samples before ``T0`` at
80, 160 and 320 MHz, so the search started at least 54, 127 and 247 samples
before ``T0``.

The fine CFO is the angle of ``Z = sum over antennas of Y[p + N] conj(Y[p])``,
where ``Y`` are the complex correlations kept with the peak. One complex
multiplier takes the antennas in turn, the sum is normalized to 20 bits and
a CORDIC gives the angle ``phi``. The fine step ``phi * 2^16 / N`` is only
known modulo one tone (``2^32 / N``), so we take the difference to the
coarse CFO modulo one tone, wrap it into half a tone either way and add it
to the coarse CFO of the chosen hypothesis. The total is right as long as
that CFO is within half a tone (78 kHz). Near the wrap the choice of the
hypothesis already resolves the 16 tones, and the channel estimator still
checks the integer CFO as before.

Fine timing is built from four modules. ``ane_fine_timing`` holds the
reference taps, the search with its state machine and peak registers, and
the verdict. ``ane_fine_metric`` holds the correlators, the magnitude CORDICs
and the metric sums, ``ane_fine_energy`` the energy rule, and
``ane_fine_cfo`` the solve pipe of the fine CFO. The latencies below are
those of ``ane_fine_timing`` at its ports.

``o_rssi_latch`` pulses one cycle after the metric of the label that
decides a confirmation. That label is normally ``p + N``, and the pulse then
comes 23 cycles after the live sample ``p + N + 255``, so the ingress
buffer's last N samples lie on the LTF. When ``p + N`` lies inside the
window, the decision and the pulse wait for the first label past the window,
and the RSSI then also covers the samples after the LTF up to that label.

The solve pipe for the fine CFO starts when the energy rule is done, 9
cycles after the metric that brings the second metric of the rule's last
label (the last column of the table above), or 1 cycle after the metric of
the first label past the window if that comes later, and ``o_sync`` follows
31 cycles after the start, 40 cycles after that metric. With the recommended window the window always
ends first (specification, symbol timing), so the verdict leaves about
``3N/16 + W + M/2 - 2`` labels after ``p + N`` (212, 425 and 852 labels,
about 2.7 us at every size). Only a larger ``FT_WINDOW`` can make a peak wait for
the end of the window. ``o_busy`` is
high from the detection to the verdict, and a detection that arrives while
busy is ignored, so the arming logic should keep the detector disarmed
meanwhile.

.. list-table:: ``ane_fine_timing`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock, synchronous active-low reset
   * - ``i_carrier``
     - in
     - ``carrier_t``
     - live bandwidth and antenna mask
   * - ``i_live``
     - in
     - ``live_t``
     - live samples with their absolute count
   * - ``i_det``
     - in
     - ``det_t``
     - detection from the packet detector
   * - ``i_det_power``
     - in
     - [32:0]
     - ``P`` of the detecting sample, taken with ``i_det``
   * - ``i_run_end``, ``i_run_end_cnt``
     - in
     - logic, [31:0]
     - end of the detecting run from the packet detector
   * - ``i_window``
     - in
     - [11:0]
     - search window in units of N/64 samples
   * - ``o_sync``
     - out
     - ``sync_t``
     - one-cycle valid, ``found`` with ``ltf_cnt`` (``T0``) and ``cfo``, or
       ``found = 0`` with zero fields
   * - ``o_rssi_latch``
     - out
     - logic
     - pulse at the confirmation
   * - ``o_busy``
     - out
     - logic
     - from the detection to the verdict

The window has to contain the first LTF peak and must end before the
second one, or the search jumps to the second copy and the confirmation
fails. With the detection ``d`` samples before ``T0`` and the strongest path
up to ``D`` after it (the delay-spread limit of CP 1/4, 113, 226 or 453
samples), ``d + D < WINDOW * N/64 < d + N``. The detection falls
between about ``0.97 N`` (early in the STF) and ``0.25 N`` (at its end)
before ``T0``, so the window is between ``1.19 N`` and ``1.25 N``. The
recommended 77 is ``1.203 N``.

Word lengths
------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Lag products and power terms
     - 25 and 24 bits per antenna, exact
   * - ``C`` and ``P`` running sums
     - 34 bits signed and 33 bits unsigned, exact
   * - Detector CORDIC input
     - ``C >> 8``, 26 bits, 16 iterations
   * - Reference phase ``theta`` and turned phase ``phi``
     - 8 and 14 bits, 2^8 and 2^14 per turn
   * - Correlation per antenna, reference and hypothesis
     - 22-bit exact sum divided by 4 (rounded down) to 20 bits signed per part
   * - Magnitude CORDIC
     - 20-bit input, 12 iterations, 21-bit magnitude
   * - Timing metric
     - 23 bits unsigned
   * - Scaled metrics ``u1`` and ``u2``, squares ``q1`` and ``q``
     - 16 and 32 bits unsigned
   * - Floor sum, window energy ``E``
     - 42 and 41 bits unsigned, exact
   * - Run sum ``G`` and run level ``D(A) M Fm``
     - 37 and 41 bits unsigned, exact
   * - Floor ``F`` and ``2 F`` of the floor test
     - 32 and 33 bits unsigned, exact
   * - Level test ``A P`` and shifted ``q1[p]``
     - 35 bits unsigned, exact, the shifted ``q1[p]`` saturated at ``2^35 - 1``
   * - Peak product ``Z``
     - 41 bits per antenna, 43-bit sum, normalized to 20 bits
   * - Angle CORDIC
     - 20-bit input, 16 iterations
   * - Coarse, fine and total CFO
     - 32-bit NCO step, 2^32 is one turn per sample

Registers
---------

The register block holds the three settings. These reset values are the ones
the testbench runs.

.. list-table::
   :header-rows: 1

   * - Setting
     - Port
     - Unit
     - Reset value
   * - ``DET_THRESH``
     - ``i_thresh``
     - Q16 of ``|C| / P``
     - ``0x8000`` (0.5)
   * - ``DET_PLATEAU``
     - ``i_plateau``
     - N/128 samples
     - 24 (three STF periods)
   * - ``FT_WINDOW``
     - ``i_window``
     - N/64 samples
     - 77 (``1.203 N``)

Verification
------------

``dv/unit/sync/gen.py`` builds the preamble from the air interface page (STF,
LTF with its guard, and a random BPSK symbol with CP 1/4 from chain 0),
passes it through fixed multipath taps with random phases per antenna, or
through equal Rayleigh taps drawn anew for every antenna, applies the CFO
and noise, and quantizes it to 12 bits at the stated level.
``model.py`` is the golden model, a NumPy implementation of both units with
exact magnitudes and angles. The testbench streams each case at the
carrier's mean sample rate with random gaps, restarts the detector between
cases, and checks:

* no detection on noise only, none while disarmed, and none from a run
  that began before the arm,
* one detection inside the STF, within 4 samples of the golden one, with the
  coarse CFO within 4 angle steps of the golden one and ``o_det_power``
  exactly equal to the golden ``P`` on the sample where the design detected,
* one run end within 4 samples of the golden one, and none without a
  detection,
* on the two restart cases, which restart the detector within the STF with
  a live sample and two more in the pipeline, the detection exactly on the
  golden sample (``gen.py`` checks that the metric clears the threshold by
  25 percent on every sample of the run, so the index is not decided by
  rounding),
* one verdict that agrees with the golden one on ``found``, and one RSSI
  latch for each confirmed verdict,
* ``T0`` within 2 samples of the golden ``T0`` and, on one-path channels,
  within ``N/64`` of the true first LTF sample. The other channels are held
  to the golden ``T0`` alone, unless the target checks them against the true
  first path (results below),
* the CFO within 4 fine angle steps of the golden CFO, and within 5 kHz of
  the true CFO modulo 16 tones.

.. list-table:: Cases (seed 1 shown, ``T0`` error against the earliest path)
   :header-rows: 1

   * - Case
     - Carrier, antennas
     - Channel, SNR, CFO
     - Result
   * - flat80
     - 80 MHz, 4
     - one path, 20 dB, +300 kHz
     - ``T0`` exact, CFO error 80 Hz
   * - multi80
     - 80 MHz, 4
     - four paths with a 0.5 early path, 10 dB, -1.2 MHz
     - ``T0`` exact, CFO error 84 Hz
   * - wrap80
     - 80 MHz, 1
     - two paths, 15 dB, +1.245 MHz, -6 dBFS, count wraps
     - ``T0`` exact, CFO error 36 Hz
   * - mask160
     - 160 MHz, 2
     - three paths with a 0.7 early path, 12 dB, +500 kHz
     - ``T0`` exact, CFO error 123 Hz
   * - flat320
     - 320 MHz, 4
     - one path, 15 dB, -700 kHz
     - ``T0`` exact, CFO error 234 Hz
   * - early320
     - 320 MHz, 4
     - 0.95 path 60 samples before the main one, 20 dB, +1 MHz
     - ``T0`` exact, CFO error 232 Hz
   * - multi320
     - 320 MHz, 4
     - four paths, 10 dB, -1.249 MHz
     - ``T0`` exact, CFO error 25 Hz
   * - edge320
     - 320 MHz, 2
     - two paths, 15 dB, -1.25 MHz, -30 dBFS
     - ``T0`` exact, CFO error 21 Hz
   * - review320
     - 320 MHz, 4
     - a path of a third of the power 60 samples before the main one, 40
       dB, +300 kHz
     - ``T0`` exact, CFO error 11 Hz
   * - limit80
     - 80 MHz, 4
     - 19 equal taps at the CP 1/16 delay-spread limit, 40 dB, -400 kHz
     - ``T0`` exact, CFO error -30 Hz
   * - quiet80
     - 80 MHz, 4
     - two paths, 50 dB, +150 kHz, -30 dBFS, so the lead quantizes to zeros
     - detection in the STF, ``T0`` exact
   * - disarmed80
     - 80 MHz, 4
     - one path, ``i_arm`` low
     - no detection
   * - stf80, stf320
     - 80 and 320 MHz, 4
     - STF followed by random samples at its own power
     - false alarm, as the golden model
   * - noise80, noise320
     - 80 and 320 MHz, 4
     - noise only, -15 dBFS
     - no detection
   * - restart80, restart160
     - 80 MHz, 4 and 160 MHz, 2
     - restart within the STF, 20 dB
     - ``T0`` exact
   * - lone160
     - 160 MHz, 4
     - STF at -22 dBFS, then noise of 0.5 LSB rms, drawn until the ratio
       band and the floor test would confirm a peak in the noise
     - false alarm
   * - latearm80
     - 80 MHz, 4
     - one path, 20 dB, armed with STF sample 524 (in the LTF guard)
     - no detection
   * - midarm160
     - 160 MHz, 4
     - two paths, 20 dB, armed with STF sample 400
     - detection a full plateau after the arm, ``T0`` exact
   * - dense80
     - 80 MHz, 4
     - 114 equal taps (delays 0 to 113), 10 dB, -22 dBFS
     - ``T0`` 4 late, as the golden model, CFO error 1997 Hz
   * - band80
     - 80 MHz, 4
     - 114 equal taps, 4 dB, -22 dBFS, ``m[p + N]`` between 0.52 and 0.73
       of ``m[p]``
     - ``T0`` 4 late, as the golden model, CFO error 3037 Hz
   * - dense160
     - 160 MHz, 4
     - 227 equal taps, 20 dB, -22 dBFS
     - ``T0`` 7 late, as the golden model, CFO error -491 Hz
   * - dense320
     - 320 MHz, 4
     - 454 equal taps, 20 dB, -22 dBFS
     - ``T0`` 55 late, as the golden model, CFO error -81 Hz
   * - tone80
     - 80 MHz, 4
     - continuous tone at 100.5 tones (15.7 MHz) with a random phase per
       antenna, -22 dBFS, 30 dB above the noise
     - false alarm
   * - three80, three320
     - 80 and 320 MHz, 4
     - the accuracy page's three Rayleigh paths (0.3, 1 and 0.3 of the
       power at 0, 40 and 112 samples, scaled by 4 at 320 MHz), 35 dB, no
       CFO
     - ``T0`` exact, CFO error 2 and -26 Hz
   * - cp8_80, cp8_160, cp8_320
     - 80, 160 and 320 MHz, 4
     - 51, 101 and 201 equal Rayleigh taps (the CP 1/8 delay-spread limit
       plus one), 35 dB, no CFO
     - ``T0`` 1, 5 and 10 late, as the golden model
   * - cp4_80, cp4_160, cp4_320
     - 80, 160 and 320 MHz, 4
     - 114, 227 and 454 equal Rayleigh taps (the CP 1/4 limit plus one), 35
       dB, no CFO
     - ``T0`` 1, 4 and 31 late, as the golden model

The verdict of stf80 and stf320 is the golden model's. The random samples
after the STF carry its power, so the largest of their metrics can pass the
level and floor tests, and only the ratio band then rejects it. Most draws
end as a false alarm, but stf80 is confirmed on seed 2. Because of its draw,
only the level test makes lone160 a false alarm.

The tone of tone80 starts where an STF would and stays on to the end of the
case. The detector takes it for an STF, and its metric is flat, so the peak
passes the ratio band (``m[p + N]`` is 0.96 to 0.97 of ``m[p]``) and the
level test (by a factor of 2.2) and stands at only 1.0 to 1.1 ``F``. The
case is drawn until the golden model without the floor test would confirm
it, so only the floor test makes it a false alarm. The design before the
floor test confirmed it on every seed.

The PPDUs of dense80, band80, dense160 and dense320 lie at the CP 1/4
delay-spread limit of their bandwidth, with no CFO. Each is drawn again until the golden model confirms
it, with the peak above the level test by a factor of at least 1.25,
``q[p]`` at least 2.5 ``F`` (1.25 times the floor test) and the golden CFO
within 4 kHz of the truth. The dense cases also need ``m[p + N]``
within 0.8 to 1.25 of ``m[p]`` and ``q[p]`` of at most 5.1 ``F`` (the
floor of the energy rule), so their peak holds a small share of the energy.
On the three seeds the four cases hold ``q[p]`` between 3.6 and 5.2 ``F``,
and pass the level test by a factor of 2.6 to 4.2.

.. list-table:: Results
   :header-rows: 1

   * - Target
     - What it runs
     - Result
   * - ``make test-sync``
     - all checks above on seeds 1, 2 and 3 (34 cases, 457 checks each),
       then seed 3 again with each unit started from a random state
     - PASS, about 97 s
   * - ``make test-sync_earliest``
     - seed 1 on the 26 cases before three80, with ``T0`` against the
       earliest path (within ``N/64``) on every PPDU case but the four on
       equal taps (348 checks)
     - PASS, about 19 s
   * - ``make test-sync_long``
     - seed 1 on three80, three320 and the six cases on equal taps at the CP
       1/8 and 1/4 limits, with ``T0`` against the window budget: no earlier
       than the last path less the delay-spread limit, and no later than the
       first path plus ``N/64`` less the drift (128 checks)
     - FAIL, 4 checks, about 6 s. The design gives the golden ``T0`` on
       every case, and the golden ``T0`` lies outside the budget on cp8_160
       (6 late, budget 0 to 4), cp4_80 (6 late, 0 to 1), cp4_160 (4 late, 0
       to 2) and cp4_320 (9 late, 0 to 5)
   * - ``make test-sync_collide``
     - seed 1 with a testbench copy of the register-file model that returns
       an unknown word when a read meets a write of its address, and in
       every cycle after the one that follows a read
     - PASS, about 6 s
   * - ``make test-fine_timing``
     - ``ane_fine_timing`` on metrics played by a stand-in for
       ``ane_fine_metric`` and the detector's ``P`` on ``i_det_power``,
       against the model's peak choice, confirmation and energy rule
       (verification page), and the cycles of the RSSI latch and the
       verdict given above, seeds 1, 2 and 3 (143 cases, 1437 to 1445
       checks each)
     - PASS, about 17 s
   * - ``make test-fine_timing_late``
     - as above, on twelve cases whose ``p + N`` or whole energy window
       lies inside the search window: later records of either hypothesis
       after a confirmed or failed ``p + N``, the window ending before, on
       and after ``p + N`` and after ``p + N + W - 1``, and a record just
       before, on and after the last energy label of the earlier choice
       (128 checks)
     - PASS, about 1 s

The dense-run gate has cases of its own in ``test-fine_timing``. A lone
label and a pair of labels ``M/2 - 1`` apart hold a run exactly on
``32 G = D(A) M Fm`` or one metric step below it, at every bandwidth on four
antennas and at 80 and 320 MHz on one, two and three (masks 0x4, 0x9 and
0x7). The label is kept on the gate and dropped below it, so in the model a
share one larger or one smaller for any antenna count, or the four-antenna
share for every count, changes ``T0`` in at least four of these cases.
``test-sync`` does not test the share. Its cases on fewer than four antennas
(wrap80, mask160, edge320 and restart160) give the same golden ``T0`` with
the four-antenna share on all three seeds.

The testbench holds its arm back by the 28 cycles from ``i_live`` to the
judgement, so the arm of latearm80 and midarm160 reaches the detector
together with the sample it was set with, and the golden detector counts the
run from that sample.

``make study-sync_confirm`` (``dv/unit/sync/study_confirm.py``) reports how
the confirmation of the golden model judges PPDUs on equal Rayleigh taps at
the delay-spread limit of every CP, at every bandwidth and antenna count and
from 3 to 30 dB SNR, as well as lone STFs, windows of noise alone and
continuous tones (specification, symbol timing). For each it counts the
detections that the specification's rule and the ratio band alone confirm,
and gives the level margins ``q[p] 2^(2 sh) N / (512 A P)`` of the peaks.
It is a report and not a test.

``make study-sync`` runs the golden model's energy rule (not the RTL) on
random channels, 40 of each at 30 and 40 dB SNR. The peak is taken as the
largest metric within ``N/2`` labels of the LTF, so the detector and the
search window play no part. Every channel gets a random fractional delay,
which also covers the stretch of the preamble by a sampling offset of 20
ppm (less than a tenth of a sample). The leak is the interference of the
paths outside the CP 1/16 window at the worse end of the drift, by the
formula of the accuracy page. ``make study-sync_t0``
(``dv/unit/sync/study_t0.py``) plays the whole top-level golden model
instead, from the detector on, on compact, sparse and dense channels up to
the CP 1/4 limit, and the accuracy page gives its figures.

The layouts of ``make pnr`` on the final RTL give the size and timing of
both units (implementation page). Fine timing has 630,988 cells after
synthesis and 665,161 after layout, with the two register-file macros of
the energy rule's ring, and the packet detector 19,444 and 21,458 with its
four register-file macros. Both meet setup and hold at both corners. Most
of fine timing's cells are the correlators: each antenna's tap line now
feeds two adder trees, one per reference, each with its tail for the
second hypothesis, and the second reference adds eight magnitudes. Line
coverage of the block's RTL is measured by ``make coverage`` (verification
page).

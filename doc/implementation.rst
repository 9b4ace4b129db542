Implementation
==============

Synthesis
---------

The whole block is synthesized flat for ASAP7 at the slow corner (RVT
cells, SS libraries) against the one constraint file ``syn/ane_ofdmrx.sdc``,
and the netlist is then timed with static timing analysis at two corners:
setup at the slow corner (SS) and hold at the fast corner (FF). ``make synth``
runs all three steps and ``tools/check_reports.py`` reads the reports. It fails
on a missing report, a line it cannot parse or a negative setup slack, and
it writes the figures to ``$(BUILD)/synth/ane_ofdmrx/figures.txt``. A
negative hold slack before layout is printed as a note and left to layout's
repair, because the unit layouts of ``make pnr`` are held to zero hold
slack on their routed parasitics. Which tool
runs each step is given in ``tools/README.rst``.

A single unit can be synthesized as its own top from the same constraints,
for example ``make synth SYN_TOP=ane_gram BUILD=build/gram``. The netlist then
lands in ``$(BUILD)/synth/ane_gram/ane_gram.v`` and the reports beside it.

Constraints
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk`` on ``i_clk``
     - 2777 ps (360 MHz, rounded down so that the clock is never relaxed),
       no ideal latency
   * - Reference of the port budgets
     - the clock pin of one of the unit's own registers
       (``-reference_pin``), so the budgets follow the clock tree at each
       corner
   * - Input delay, every input but ``i_clk``
     - 500 ps maximum, 50 ps minimum
   * - Output delay, every output
     - 500 ps maximum, -20 ps minimum
   * - Driving cell, every input but ``i_clk``
     - ``BUFx2_ASAP7_75t_R`` (ASAP7 RVT), output ``Y``
   * - Load, every output
     - 5 fF
   * - Reset ``i_rst_n``
     - timed as a data input, with the input budget and driving cell
   * - Slew limit, whole design
     - 320 ps, the libraries' own default
   * - Timing exceptions
     - none

Every input is driven by a small ASAP7 RVT buffer, which stands for the
last cell of the neighbour that sends it. Its slew therefore grows with
the load that the unit hangs on the port, and a port with a wide fan-out
must be buffered, where an ideal edge would have hidden it. The buffer's
own delay comes on top of the input delays. Every output drives 5 fF, which
stands for about 25 um of signal wire to the neighbour (0.17 fF/um in the
platform's RC settings) and the input of one of its flops or buffers
(0.5 fF).

The reset is synchronous, so it reaches the flops only at their data pins
and is timed like any other input, from the same driving cell. Its wide
net is buffered like that of any other input. The three readies are driven from flops
(see the interface page, section Reset), so no path runs from ``i_rst_n`` to
an output port. The port budgets leave a neighbour on the same clock 500 ps
for its clock-to-output time, logic and wire.

The budgets count from the clock's arrival at one of the unit's own
registers, because the neighbours' flops hang on the same clock tree. Two
earlier forms failed hold after layout. Budgets on the clock port itself
made every input path need hold buffers as deep as the tree (the weight
former's hold repair stopped at -286 ps after 42,707 buffers). A virtual
clock with 200 ps of source latency stood for the tree at the slow corner
but not at the fast one, where a unit's tree is about 100 ps, so every
output path needed about 120 ps of hold buffers and ``ane_ingress`` still
missed hold by 7 ps. With the reference pin the same ingress layout meets
hold at BC by 24.9 ps with 136 hold buffers instead of 1,150. The clock has
no ideal latency, because static timing gives a reference pin only the
source latency, and any other value would move every input against the
registers before the tree is built. The minimum delays model the fastest
clock-to-output time of a neighbour's flop at the fast corner and a 20 ps
hold requirement at the receiving flop.

Memories
~~~~~~~~

Every RAM wrapper over 4,096 bits is built from the platform's fakeram
macros (one-port ``fakeram7`` and the 1R1W ``fakeregfile``), and the smaller
arrays stay flops. Synthesis refuses any inferred memory above 4,096 bits,
and the check script fails if one is reported.

Results
~~~~~~~

The figures below were measured by ``make synth`` on the full-size block at
commit ``136ac27``, the final RTL of this release, with the present
constraints (a load on every output and a driving cell on every input).
The run took 29 minutes on four threads (``SYN_THREADS=4``), with a test
run on the other cores during its static timing. Its peak memory was not
recorded; a first run beside a full ``make test`` was stopped by the
out-of-memory killer of this 23 GB machine, so the run needs the machine
to itself, and static timing at FF alone held 11.7 GB.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells (registers)
     - 2,869,946 (439,400)
   * - Cell area
     - 778,128 um2, macros included
   * - Macros
     - 401: 80 ``fakeram7_2048x39``, 16 ``fakeram7_256x256`` and 305
       ``fakeregfile_128x64``
   * - Memory bits in macros
     - 9,936,896
   * - Arrays kept as flops
     - 20 arrays, 27,374 bits
   * - Setup slack, estimate of synthesis (SS)
     - +76 ps, latest path in ``g_lane[1].u_gram`` (into ``off_p_r``)
   * - Setup slack, static timing at SS
     - +385.6 ps, worst end in ``u_llr_framer.g_stream[3].u_fifo``
       (``rd_ptr_r``)
   * - Hold slack, static timing at FF
     - +0.9 ps, at a data pin of a register-file macro of the H delay of
       ``g_lane[1].u_wform``
   * - Pins over the libraries' slew limit (320 ps)
     - 23,830 at SS, 14,802 at FF, left to layout's buffering
   * - Pins over the libraries' load limit
     - 1,141 at SS, 1,141 at FF, left to layout's buffering

Against the run on ``31843f1`` of release 1.0.4 (2,489,860 cells with
405,864 registers, +22 ps in the estimate, +167.2 ps at SS and -2.3 ps of
hold at FF), this run has 380,086 more cells and 33,536 more registers.
Only fine timing changes between the two, apart from the version word: its
second reference with a second adder tree and magnitude per antenna, and
the new ``T0`` rule with its two register-file macros. Fine timing
synthesized alone in ``make pnr`` has 630,988 cells (98,730 registers) on
``b14277a``, whose RTL is that of ``136ac27``, against 374,749 on
``31843f1``. The flat netlist numbers its
gates, so the rest of the difference could not be placed in units.

Against the run on ``8676d72`` of release 1.0.3 (2,579,585 cells with
405,693 registers, +4 ps in the estimate, +417.5 ps at SS and -4.9 ps of
hold at FF), this run has 89,725 fewer cells and 171 more registers. The
synthesis is repeatable: ``make synth-netlist`` on ``8676d72`` again, on
two threads instead of four, gave the same cells, registers, area and
estimate, and static timing of that netlist the same +417.5 ps. The
difference therefore comes from the RTL between the two commits, but not
from logic that was removed. That RTL adds the detector's power sum with
its registers in ``ane_pkt_det`` and ``ane_fine_timing``, fine timing's
new confirmation and a new version word, which add about 2,000 cells in
the unit syntheses of ``make pnr``. The register counts differ only in fine
timing (+80), the packet detector (+99) and the estimator (-8). Almost all
of the drop lies in the form of the adders: this run has 44,306 more
full-adder cells than that of ``8676d72``, about 80,200 fewer XOR and XNOR
gates and about 33,800 fewer majority gates, so synthesis builds more of
the block's adds from full-adder cells. Which adds changed form, and why a
change in two units moves adds elsewhere, could not be told from the
numbered gates.

The worst end at SS is a pointer of an LLR framer FIFO, whose logic no
change of this release touches. Its path runs through the FIFO's read
enable, which drives the pins of seven macros (36 fF) from one small gate
with 1.5 ns of slew and is left to layout's buffering. On ``8676d72``
every path into the framer's FIFO registers met the clock at SS by
1,212 ps or more, and the latest of them passed a read enable driven by an
inverter at 0.37 ns of slew. The framer's paths thus lost about 1,050 ps,
and the block's worst slack 250 ps, through the gate that synthesis picks
for that unbuffered net. The framer laid out alone meets setup at WC by
1,175.5 ps.

Against the run on ``0280b74`` of release 1.0.2 (2,503,995 cells, +32 ps in
the estimate, +354.1 ps at SS, -0.6 ps of hold at FF, on the former
constraints), the run on ``8676d72`` had 75,590 more cells and 466 more
registers. The changes between the two are the load and driving cells of
the constraints, the saturating exponents of the MMSE lanes, the
sequencer's loss tracker and the ingress's window count, and the extra
cells were not attributed to them one by one. The estimate's margin shrank
to 4 ps on a path that no change of release 1.0.3 touches, and static
timing at SS gained 63 ps.

The update added 132,154 cells and 27,189 registers on ``a2a76df`` to the
run before it, which had the midambles and the stage splits below but not
the update (2,353,025 cells, +28 ps in the estimate, +240.8 ps at SS and
-4.9 ps of hold at FF, on a tree whose commits were not kept).

``make synth`` passes on this run, as it did on ``bd488ed``, on
``8676d72``, on ``a2a76df`` and on the run before the update. The release
1.0.1 run, on commit ``ded16b7``, had failed on the estimate alone. Its
latest path was the
50-bit subtraction into ``k_part_r`` in the inverter's K stage
(``ane_herm_inv_kl``), which synthesis built as a chain of 44 full adders
and put 7 ps over the clock, and two wide adds of the weight former (into
``gg_r``) missed it by 5 and 4 ps. Static timing of that netlist met the
clock at SS by 242.7 ps. Two changes closed the estimate. The RTL splits
the first difference of K, and that of C, which missed by 5 ps in
``ane_herm_inv`` alone, at its middle borrow over two stages, and forms the
weight former's products with the row scale as two half products that are
added in the next stage (MMSE unit page). Those paths then met the
estimate, but a trial of ``ane_herm_inv`` alone put the next 50-bit adds
(``c_part_r`` to ``c_r``, ``k_part_r`` to ``k_r``) and a 24-bit multiply
5 to 8 ps over the clock instead. Synthesis sizes each add to just fit the
period it aims at, so the script now aims at 99% of the clock
(``tools/README.rst``). ``ane_herm_inv`` alone then met the estimate by 60 ps
in the same area to within 0.1%, ``ane_wform`` alone by 52 ps and the whole
block by 28 ps, before the update was added.

The hold miss is left to layout, whose unit runs all meet hold at BC.
The release 1.0.1 run on ``ded16b7`` gave 2,319,186 cells (369,859
registers), -7 ps in the estimate, +242.7 ps at SS and -4.7 ps of hold at
FF. Release 1.0's run, on commit ``a52860e``, gave 2,329,131 cells (365,893
registers), +54 ps in the estimate, +294.5 ps at SS and -4.7 ps of hold at
FF. The run before that, on commit ``30d7e10`` before the fine-timing fix,
gave 2,315,428 cells, +14 ps in the estimate (in ``u_chest.u_icfo``) and
+275.5 ps at SS, so the estimate's worst path moves between runs by some
tens of picoseconds. One run earlier, on
commit ``6796b04``, static timing at SS missed by 517.0 ps at 59 endpoints,
53 in the ingress buffer's power squares and 6 in the fine-timing metric's
sample label. Both started at ingress registers whose outputs synthesis left
unbuffered (the live sample register, with a fan-out of 35 through one small
inverter and 2.27 ns of slew, and the live sample count). Commit ``30d7e10``
gives the sync units and the power squares their own copies of those
registers, which closed both.

The two-lane change made the block half as large again (second FFT core
per antenna, second MMSE lane, even and odd memory halves), and these paths
were fixed in the RTL on the way, each without a change of the units'
latency unless stated:

.. list-table::
   :header-rows: 1

   * - Path
     - Before
     - Fix
   * - LTF unit of the estimator, ripple behind ``z_now_re_r``
     - -871.8 ps at SS
     - Z rounding and saturation a stage each, antenna sums over two stages
   * - Gain product of the rotating CORDIC
     - -42 ps in the estimate
     - two registered half products, added in the output stage
   * - Estimator tone registers into the 32-bit tone-phase product
     - slow at SS (11 to 15 readers on small cells)
     - the product split in two partial products, each with its own copy of
       the tone register
   * - FFT delay-line read address into 12 macros
     - -352 ps at SS (unit alone)
     - pointer copies per column group of macros, at most four macros a net
   * - Weight former's H-delay read address into 9 macros
     - -2,088.9 ps at SS (unit alone)
     - one RAM per macro column, each with its own pointers
   * - Integer CFO metric, 48-bit sum
     - +2 ps in the estimate
     - added in two halves over two cycles
   * - SINR report accumulator, 52-bit add
     - +1 ps in the estimate
     - two halves, the report one cycle later
   * - Inverter three-term sums and the Schur stage's last sum
     - -13.6 and -3.0 ps in the block estimate
     - two terms a stage, in spare cycles of the schedule (latency still 41)
   * - First difference of the inverter's K and C sums, 50-bit subtraction
     - -7 ps in the block estimate (K), -5 ps in the estimate of
       ``ane_herm_inv`` alone (C)
     - low half with its borrow, then the high half, in spare cycles of the
       schedule (latency still 41)
   * - Weight former's products with the row scale, into ``gg_r``
     - -5 and -4 ps in the block estimate
     - two half products, added in the next stage (``WFORM_LAT`` 17 to 18)

The pins over the slew limit are almost all macro inputs (data, address
and enables) that synthesis does not buffer, with ``set_max_transition``,
fan-out or capacitance limits alike. On the netlist of ``6796b04`` they were
8,466 in the estimator, 3,988 in the ingress buffer, 2,506 in the FFT, 1,026
in the weight store, 518 in the LLR framer, 308 in the symbol buffer, 301 in
the pilot tracker, 67 in the packet detector, 7 in the weight former (macro
enables from the reset), 1 in fine timing and 3,900 on gates without a unit
name. Layout builds their buffer trees, and every unit meets setup and hold
on its routed parasitics.

The hold misses are all at data pins of the ``fakeregfile`` macros, whose
library gives a flat hold time of 50 ps at every corner. A register that
writes such a macro through a single inverter arrives 45 ps after the edge.
Hold before layout is left to layout's repair, which inserts hold buffers
there.

Synthesis builds each add as the slowest adder that it expects to fit the
period it aims at, so at an aim of the whole period the estimate sat within
about 10 ps of the clock on most wide adds and its latest path moved between
runs. A unit synthesized alone could miss it by a few picoseconds where the
block met it (``ane_herm_inv`` alone at -5 ps on the inverter's C sum).
With the aim at 99% of the period the block and every unit run alone met
the estimate by 28 ps or more before the update (section Units synthesized
alone), and the block with the update meets it by 22 ps (by 4 to 32 ps
in the runs from ``a2a76df`` on).

Units synthesized alone
~~~~~~~~~~~~~~~~~~~~~~~

Each of the 18 units that ``make pnr`` lays out, and the H store, was also
synthesized as its own top with ``make synth SYN_TOP=<unit> SYN_THREADS=2``
on the RTL and scripts of the stage splits, before the update, in the tree
whose commits were not kept. The update changed the pilot tracker, the
symbol buffer, the weight former, the weight store, the H store, the
register block and the sequencer since, and added the channel updater and
the refresh loop. Those units were synthesized again only as the first
step of their layouts below (the estimate of synthesis, without static
timing of the unit alone). The ports of a unit then carry the SDC's 500 ps budgets, where
in the block most of them are driven by a neighbour's register. Every run
meets the estimate of synthesis, and 17 of the 19 pass. The shared library
modules (FIFO, RAM wrappers, CORDICs, reciprocal, complex multiplier),
which have unit tests but no top of their own in the block, were not
synthesized alone. The row of ``ane_fine_timing`` was measured again on
``b14277a``, whose RTL is that of ``136ac27``, with ``SYN_THREADS=4``.

.. list-table:: Units synthesized alone (``make synth SYN_TOP=<unit>``)
   :header-rows: 1

   * - Unit
     - Cells
     - Estimate (ps)
     - Setup SS (ps)
     - Result
   * - ane_fine_timing
     - 630,988
     - +41
     - +350.7
     - pass
   * - ane_wform
     - 313,914
     - +52
     - +359.1
     - pass
   * - ane_chest
     - 257,559
     - +34
     - +375.6
     - pass
   * - ane_herm_inv
     - 202,251
     - +60
     - +315.5
     - pass
   * - ane_fft
     - 172,124
     - +38
     - +490.7
     - pass
   * - ane_demapper
     - 79,554
     - +45
     - +372.0
     - pass
   * - ane_gram
     - 70,861
     - +44
     - +450.4
     - pass
   * - ane_pilot_track
     - 75,247
     - +35
     - +278.4
     - pass
   * - ane_detector
     - 43,411
     - +29
     - +343.2
     - pass
   * - ane_llr_framer
     - 35,611
     - +28
     - -294.2
     - fail (setup at SS)
   * - ane_feeder
     - 47,396
     - +87
     - +351.6
     - pass
   * - ane_pkt_det
     - 19,334
     - +29
     - +287.3
     - pass
   * - ane_wform_rpt
     - 11,110
     - +46
     - +351.0
     - pass
   * - ane_ingress
     - 8,197
     - +185
     - +553.4
     - pass
   * - ane_sequencer
     - 8,314
     - +40
     - +567.7
     - pass
   * - ane_wstore
     - 6,056
     - +63
     - -292.1
     - fail (setup at SS)
   * - ane_csr
     - 2,234
     - +230
     - +754.4
     - pass
   * - ane_symbuf
     - 2,498
     - +671
     - +1093.7
     - pass
   * - ane_hstore
     - 8,456
     - +1065
     - +1290.8
     - pass

``ane_llr_framer`` fails static timing at SS by 294.2 ps. Its latest path
starts at the ``i_abort`` port, 500 ps after the clock, runs through the
live check of a stream FIFO's head into the FIFO's read logic, and passes a
gate that drives 36 fF of macro pins with 1.5 ns of slew, which synthesis
leaves to layout's buffering. The same run with the former aim of the whole
period gave -338.0 ps, so the miss does not come from the changes above. In
the block the abort comes from a register, and the same FIFO count is the
worst end at SS with +240.8 ps. Laid out, the framer meets setup at WC by
1,175.5 ps (Layout section), with the port budgets, loads and driving cells
of the same SDC.

``ane_wstore`` fails static timing at SS by 292.1 ps. Its latest path runs
from the ``i_wwr`` port, 500 ps after the clock, through the write address
decode into the address pins of 16 macros (80 fF), which synthesis leaves
unbuffered and drives from one small gate (3.3 ns of slew). At the former
aim the same run passed with +97.9 ps on the same path, where synthesis had
picked a stronger gate for that net, so this miss comes with the new aim.
Synthesis does not see the macro pins' load, so which gate it picks there is
chance. In the block ``i_wwr`` comes from the weight former's output
register and static timing meets the clock at SS with at least 240.8 ps.
Laid out with its macros in column groups, the unit meets setup at WC by
437.5 ps with the port budgets, loads and driving cells of the same SDC
(section Layout).

Two units stopped in the check before. ``ane_pilot_track`` stopped on a
synthesis warning that its output could carry x from the running phase
adder before the first data tone, and that adder now has a reset (backend
unit page). ``ane_ingress`` stopped on a warning that its kept copies of the
live sample and count registers are one net with its output ports, so their
names go. That only happens where the unit is the top and changes no logic,
so ``tools/check_reports.py`` accepts that warning and says why.

The layout results, after repair, are in the Layout section.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gatesim`` runs the netlist of the block with the ASAP7 cell models of
the flow's platform folder, in zero delay, and the macro models of
``rtl/macro_models``. It is not part of CI. It runs the reset testbench and
then two cases of the top-level testbench, and stops at the first run that
fails.

.. list-table::
   :header-rows: 1

   * - Run
     - What it checks
   * - ``gate_reset`` (``dv/gate/tb_ane_gate_reset.sv``)
     - the netlist starts with every flop and macro at x, is held in reset
       for 16 cycles with known inputs, and every control output (valids,
       readies, TLASTs, PREADY, PSLVERR, IRQ) is known from the second
       cycle of reset on and for 64 cycles after it
   * - ``gate_top`` (the top-level testbench, case ``gate.bpsk_1sym_80``)
     - one 80 MHz BPSK PPDU with a single data symbol, from the
       reference model, decoded and compared as in ``make test``
   * - ``gate_track`` (the top-level testbench, case ``gate.track_80``)
     - one 80 MHz PPDU of four 64-QAM streams and three data symbols at
       15 dB over 8 taps, with ``TRACK`` at 0x31 (update on, ``MU`` 3), compared
       as in ``make test`` with the model running the same update, including
       ``CNT_TRACK_SKIP`` against the model's gated tones; then
       ``dv/gate/track_effect.py`` checks on the tap dump that data symbols
       1 and 2 lie nearer the model with the update than the model without it

The netlist is wrapped under the block's own name
(``dv/gate/ane_ofdmrx_gates_wrap.sv``). The weight-pass flags that the
top-level testbench probes inside the block have no port, so the wrapper
ties them to zero and the requirement targets are not measured at gate
level.

On the netlist of the synthesis run above (commit ``136ac27``) all three
runs pass, run one after another by ``make gatesim`` in 27 minutes on four
cores of a loaded machine.

.. list-table::
   :header-rows: 1

   * - Run
     - Checks
     - Result
     - Cycles, wall time
   * - ``gate_reset``
     - 172
     - pass
     - 9 s in all
   * - ``gate_top``
     - 7,480
     - pass, tap EVM -33.59 dB (model -33.71 dB, limit -33.21 dB), no wrong
       hard decision
     - 28,698 cycles in 509 s (56 a second)
   * - ``gate_track``
     - 12,946
     - pass, tap EVM -6.87 dB (model -6.87 dB, limit -6.37 dB), no sure
       soft bit of the wrong sign, ``CNT_TRACK_SKIP`` 113 as in the model;
       symbols 1 and 2 at -40.94 and -38.42 dB from the model with the
       update, and at -24.02 and -21.59 dB from the model without it
     - 33,594 cycles in 1,068 s (31 a second)

The tap dump of ``gate_track`` is the same, byte for byte, as that of
``make test-gate_track`` on the RTL of the same commit. The netlists of
``31843f1`` (release 1.0.4), ``bd488ed``, ``8676d72`` (release 1.0.3) and
``0280b74`` (release 1.0.2) gave the same figures.

The update case first had two QPSK streams. With the gate thresholds of
``0280b74`` it gated no tone, in the design or in the model, so the gate's
skip path went unexercised at gate level (that run passed with 10,060
checks). With four 64-QAM streams the post-detection SINR of some tones
falls below the 64-QAM threshold of 1 dB, and the gate skips 113 tones.
The table gives this run, on the same netlist.

The update case takes about 33,600 cycles against 28,700 for the BPSK case,
because the two data symbols detected with refreshed weights add 2,448 cycles
each. A midamble would need at least 17 data symbols, since the period is at
least 16, which would double the run, so the midamble pass is left out.
``make test-gate_track`` runs the same case on the RTL, also from x, outside
``make test``. On the RTL of ``0280b74`` it passes with the figures of the
netlist above (33,594 cycles in 16 s). Its first run, with the two QPSK
streams and the former thresholds, failed in the top level's refresh
assertions, whose bookkeeping indexed its arrays by the signed tone
(verification page, section Start state), which has since been fixed.

Layout
------

The block is laid out unit by unit. Its 21 units come to about 2.13 million
cells after synthesis (the sum of the table below), far past the 40,000
cells up to which the requirements expect a layout of the whole block, so
each unit that the top instantiates is laid out as its own top. The flow
here takes every unit at its full size (up to 631,000 cells in
``ane_fine_timing``), so no unit was reduced or split. All units share one
flow configuration (``pnr/config.mk``) and the block's one SDC
(``syn/ane_ofdmrx.sdc``), which finds its ports by ``all_inputs`` and
``all_outputs`` and so serves a unit as well as the block. The top's own
debug-tap register and the wiring between the units are not laid out. The
two MMSE lanes instantiate the same modules, so ``ane_gram``,
``ane_herm_inv`` and ``ane_wform`` are each laid out once.

``make pnr`` runs these steps for each unit:

#. the netlist step of synthesis (``make synth-netlist SYN_TOP=<unit>``),
   which also writes the inner stages of the run,
#. the stock OpenROAD-flow-scripts flow on the router, from floorplan to GDS,
#. two equivalence proofs: the RTL against the synthesis netlist, with the
   stages of that run as hints and the fakeram macros compared at their
   pins, then the synthesis netlist against the routed netlist, flop for
   flop,
#. ``pnr/check_layout.py`` on the flow's reports and the two verdicts.

``make pnr PNR_UNIT=ane_gram`` runs one unit, and ``make pnr-equiv-<unit>``
repeats the proofs of a unit that is already laid out. Two units run at once
(``PNR_JOBS``), each on four cores, largest first. The target is not part of
CI. Layout resizes cells and adds buffers but keeps every register, so the
second proof pairs the flops one to one and takes seconds, while the first
carries the weight (11 minutes for ``ane_herm_inv``).

.. list-table:: Flow settings
   :header-rows: 1

   * - Setting
     - Value
   * - Cells
     - ASAP7 RVT
   * - Corners
     - WC (SS, 0.63 V, 100 C), which drives optimization, and BC (FF,
       0.77 V, 25 C), both judged for setup and hold
   * - Clock and ports
     - as in the SDC, every port with a minimum and a maximum delay, every
       input with a driving cell and every output with a load
   * - Core utilization, placement density
     - 45 % and 0.62, and 30 % and 0.45 in ``ane_wform`` and in every unit with
       register-file macros
   * - Macro placement
     - the macro placer with a 2 um halo (10 um in units with register-file
       macros), and register-file macros in back-to-back pairs with their pin
       edges on the M5 and M3 grids by ``pnr/macro_place.tcl`` (section
       Register-file macros), and in ``ane_wstore`` its macros in column
       groups around channels of standard cells by ``pnr/wstore_macros.tcl``,
       with the data ports beside their group (section Weight store macros)
   * - Hold margin of the repair
     - 30 ps

A unit passes when all of these hold. A missing report or section, or a line
of ``6_checks.rpt`` that the script does not know, fails the unit as well.

.. list-table:: Pass criteria
   :header-rows: 1

   * - Criterion
     - Read from
   * - every signal net has a wire
     - ``6_checks.rpt``, written by the hook ``pnr/final_checks.tcl``
   * - no router DRC violation and no antenna violation
     - ``5_2_route.json`` and ``5_route_drc.rpt``
   * - no negative setup slack and no negative hold slack, each at WC and
       at BC, on the parasitics extracted from the routed layout
     - ``6_checks.rpt``
   * - every port but the clock has a minimum and a maximum delay, every
       input but the clock a driving cell and every output a load, and no
       endpoint is unconstrained
     - ``6_final.sdc`` against the ports of ``6_final.v``, and
       ``check_setup`` in ``6_checks.rpt``
   * - both proofs end with exit code 0 (no answer is a failure)
     - ``equiv/rtl/exit_code`` and ``equiv/layout/exit_code``

Results
~~~~~~~

Area counts standard cells and macros, and the cell count leaves out fill
and tap cells. The run time covers the whole target, synthesis and both
proofs included, and it depends on the load of the machine. The Commit
column names the tree that the run read.

Every unit of the layout list was laid out on the present constraints,
with the load and the driving cell on every port (section Constraints),
and judged at both corners. The two units whose netlist this release
changes were laid out on ``b14277a``, whose RTL is the final RTL of this
release (``136ac27``), with ``make pnr PNR_UNIT=<unit> PNR_JOBS=1
PNR_CORES=4 SYN_THREADS=4``: ``ane_fine_timing`` while the gate-level runs
and a test run used the other cores, and ``ane_csr``, whose only change is
the version word, after it. The packet detector was laid out on
``bd488ed``, which holds its final RTL. The other eighteen were laid out on
the RTL of release 1.0.3. Twelve of them were laid out on ``c77c87f``,
``73e8524`` or ``9e0870c``, two at a time with ``make pnr PNR_UNIT=<unit>
PNR_JOBS=1 PNR_CORES=3 SYN_THREADS=3``. Those three commits hold the same
RTL and the same constraints, and differ only in a comment of the SDC, the
layout check and this page. Five (``ane_wform``, ``ane_herm_inv``,
``ane_gram``, ``ane_wform_rpt`` and ``ane_ingress``) were laid out on
``30ab836``, three at a time with ``PNR_JOBS=3 PNR_CORES=2
SYN_THREADS=2``, and ``ane_sequencer`` on ``8676d72``, the final RTL of
release 1.0.3. Every unit passes every criterion, ``ane_chan_update`` with
its proof against the RTL started from reset (below). ``ane_refresh_loop``
needs a core utilization of 30 % because its 2,160 ports need more core
edge than 45 % leaves, and ``ane_fine_timing`` takes the 30 % of the units
with register-file macros for its two. ``ane_lane_mux`` has no register,
so it has no clock pin for the constraints' port reference, and its paths
are timed in the block by ``make synth``.

A row holds for the final RTL when the unit's netlist is shown unchanged.
We read the unit on both commits with Yosys (``read_slang
--ignore-assertions -D SYNTHESIS``, macros as black boxes), flatten it,
drop the attributes and compare the two netlists as text. Release 1.0.4
showed every unit but ``ane_fine_timing`` to give the same netlist on its
layout commit and on ``31843f1``. Between ``31843f1`` and ``136ac27`` the
same comparison gives the same netlist for the nineteen units other than
``ane_fine_timing`` and ``ane_csr``, and tells those two apart. Only the
fine-timing files and the version word of the package change between the
two commits, and only the register block reads that word. Earlier runs of
the comparison told ``ane_fine_timing``, ``ane_pkt_det`` and ``ane_csr``
apart between ``8676d72`` and ``bd488ed``, and ``ane_sequencer`` and
``ane_csr`` between ``9e0870c`` and ``8676d72``, which shows that it sees a
change of logic.

``ane_chan_update`` passes with its proof against the RTL started from a
reset. Without one, the checker paired none of its registers and gave no
answer within 1,800 s (exit code 2), on this layout as in every earlier
attempt, and its diagnosis named the reset. ``make pnr`` therefore gives
the unit's job a reset of two cycles (``EQUIV_FROM_RESET`` in
``pnr/pnr.mk``), and the proof passes in about 17 minutes. The claim is
narrower than that of the other units, which hold from any power-up state
of the netlist: this one holds from a reset on. The proofs were run again
with ``make pnr-equiv-ane_chan_update`` on ``915cc6e`` against the
synthesis and routed netlists of ``9e0870c``, whose netlist of the unit is
the same as the final RTL's. Every unit of the layout list now passes.

``ane_wstore`` failed its first layout on ``a2a76df`` by 6,266.7 ps of setup
at WC (2,408.3 ps at BC). Its worst path, from ``rd_scale_r`` into
``sinr_prod_r`` through the SINR mantissa multiply, had 8 logic cells but
223 repeaters over 10.8 mm of wire on a 700 um die, and the slack was
already -13.1 ns after global placement, where synthesis had estimated
+63 ps. The pin placer had put the ports of the read record and of the
write data on all four edges, and each register group of the read path was
pulled between them. The 18 flops of ``rd_scale_r`` lay between 23 and
694 um in x and between 12 and 689 um in y, and the full adders of one
multiply stood up to 600 um apart, joined by chains of repeaters. The
macros are therefore placed in column groups, with each group's data
ports beside it (section Weight store macros). The worst path at WC is
still the multiply from ``rd_scale_r`` into ``sinr_prod_r``, now without a
repeater, and it meets the clock by 437.5 ps.

.. list-table:: Layout results (``make pnr``)
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Area (um2)
     - Utilization
     - Cells after layout
     - Macros
     - Setup WC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Hold BC (ps)
     - Router DRC
     - Proofs, synthesis against RTL and routed against synthesis (exit codes)
     - Run time (min)
     - Commit
     - Result
   * - ane_ingress
     - 8,545
     - 20,036
     - 32 %
     - 18,277
     - 64
     - 611.5
     - 1486.5
     - 63.1
     - 19.1
     - 0
     - equivalent (0, 0)
     - 2
     - ``30ab836``
     - pass
   * - ane_pkt_det
     - 19,444
     - 4,272
     - 32 %
     - 21,458
     - 4
     - 384.4
     - 1623.5
     - 32.5
     - 22.7
     - 0
     - equivalent (0, 0)
     - 2
     - ``bd488ed``
     - pass
   * - ane_fine_timing
     - 630,988
     - 87,440
     - 31 %
     - 665,161
     - 2
     - 388.0
     - 1409.6
     - 36.2
     - 26.7
     - 0
     - equivalent (0, 0)
     - 27
     - ``b14277a``
     - pass
   * - ane_feeder
     - 47,417
     - 7,852
     - 47 %
     - 50,169
     - 0
     - 748.8
     - 1610.2
     - 40.7
     - 27.3
     - 0
     - equivalent (0, 0)
     - 1
     - ``9e0870c``
     - pass
   * - ane_fft
     - 171,988
     - 41,240
     - 32 %
     - 196,652
     - 54
     - 413.0
     - 1534.4
     - 43.2
     - 25.3
     - 0
     - equivalent (0, 0)
     - 5
     - ``9e0870c``
     - pass
   * - ane_symbuf
     - 2,798
     - 55,057
     - 45 %
     - 5,183
     - 16
     - 1386.1
     - 1842.7
     - 36.0
     - 29.4
     - 0
     - equivalent (0, 0)
     - 1
     - ``9e0870c``
     - pass
   * - ane_chest
     - 257,565
     - 72,800
     - 32 %
     - 294,402
     - 112
     - 261.2
     - 1304.0
     - 38.8
     - 22.5
     - 0
     - equivalent (0, 0)
     - 7
     - ``c77c87f``
     - pass
   * - ane_gram
     - 71,323
     - 9,965
     - 48 %
     - 76,748
     - 0
     - 372.9
     - 1353.8
     - 63.7
     - 29.1
     - 0
     - equivalent (0, 0)
     - 3
     - ``30ab836``
     - pass
   * - ane_herm_inv
     - 211,333
     - 30,295
     - 48 %
     - 228,277
     - 0
     - 315.0
     - 1579.2
     - 36.1
     - 24.1
     - 0
     - equivalent (0, 0)
     - 5
     - ``30ab836``
     - pass
   * - ane_wform
     - 312,866
     - 47,775
     - 32 %
     - 346,326
     - 8
     - 191.7
     - 1267.8
     - 29.2
     - 27.0
     - 0
     - equivalent (0, 0)
     - 12
     - ``30ab836``
     - pass
   * - ane_wform_rpt
     - 11,141
     - 1,580
     - 48 %
     - 12,028
     - 0
     - 473.6
     - 1639.9
     - 34.9
     - 28.2
     - 0
     - equivalent (0, 0)
     - 1
     - ``30ab836``
     - pass
   * - ane_wstore
     - 6,055
     - 220,203
     - 46 %
     - 20,430
     - 64
     - 437.5
     - 1410.1
     - 32.8
     - 25.3
     - 0
     - equivalent (0, 0)
     - 1
     - ``9e0870c``
     - pass
   * - ane_detector
     - 43,362
     - 6,269
     - 48 %
     - 45,976
     - 0
     - 424.6
     - 1366.8
     - 33.8
     - 28.6
     - 0
     - equivalent (0, 0)
     - 1
     - ``9e0870c``
     - pass
   * - ane_pilot_track
     - 76,145
     - 15,206
     - 32 %
     - 82,882
     - 10
     - 361.8
     - 1325.3
     - 29.2
     - 27.6
     - 0
     - equivalent (0, 0)
     - 2
     - ``73e8524``
     - pass
   * - ane_demapper
     - 79,554
     - 10,276
     - 47 %
     - 84,159
     - 0
     - 318.8
     - 1583.6
     - 37.9
     - 28.4
     - 0
     - equivalent (0, 0)
     - 2
     - ``9e0870c``
     - pass
   * - ane_llr_framer
     - 36,411
     - 16,003
     - 32 %
     - 46,228
     - 35
     - 1175.5
     - 1737.4
     - 33.2
     - 27.3
     - 0
     - equivalent (0, 0)
     - 1
     - ``9e0870c``
     - pass
   * - ane_sequencer
     - 9,137
     - 1,364
     - 50 %
     - 10,430
     - 0
     - 464.9
     - 1386.2
     - 33.7
     - 29.1
     - 0
     - equivalent (0, 0)
     - 1
     - ``8676d72``
     - pass
   * - ane_csr
     - 2,681
     - 340
     - 50 %
     - 2,928
     - 0
     - 1173.7
     - 1493.4
     - 65.2
     - 32.4
     - 0
     - equivalent (0, 0)
     - 1
     - ``b14277a``
     - pass
   * - ane_chan_update
     - 111,610
     - 18,986
     - 32 %
     - 122,804
     - 8
     - 240.5
     - 1488.0
     - 42.1
     - 21.1
     - 0
     - equivalent (0, 0), from reset
     - 32, and 20 for the proofs again
     - ``9e0870c``, proofs on ``915cc6e``
     - pass
   * - ane_hstore
     - 9,534
     - 46,747
     - 46 %
     - 17,941
     - 16
     - 1584.9
     - 1925.5
     - 77.0
     - 23.5
     - 0
     - equivalent (0, 0)
     - 1
     - ``9e0870c``
     - pass
   * - ane_refresh_loop
     - 5,194
     - 748
     - 31 %
     - 4,785
     - 0
     - 1428.0
     - 1606.3
     - 36.9
     - 28.9
     - 0
     - equivalent (0, 0)
     - 1
     - ``9e0870c``
     - pass

Every unit passes on its commit. The smallest setup slack at WC is that
of ``ane_wform`` (191.7 ps), then those of ``ane_chan_update`` (240.5 ps,
from the step products ``uprod_r`` into the sums ``usum_re_r``) and
``ane_chest`` (261.2 ps). The smallest hold slack at BC is that of
``ane_ingress`` (19.1 ps), then those of ``ane_chan_update`` (21.1 ps, at
a data pin of a macro of its bin delay line), ``ane_chest`` (22.5 ps) and
``ane_pkt_det`` (22.7 ps).
The estimator's latest path at WC starts at the input ``i_smooth_thresh``
and runs into the smoothing flag of ``u_icfo``. Its input delay counts from
a reference register whose clock arrives 477 ps into the tree, and the
driving cell adds 2.6 ps to it. Its smallest hold slack at BC lies between
two stages of a derotator CORDIC (``y_r[15]`` to ``y_r[16]`` of
``u_mimo.u_derot``). Setup at BC is met by 1,267.8 ps or more in every
unit (``ane_wform``), and hold at WC by 29.2 ps or more (``ane_wform`` and
``ane_pilot_track``). Every unit with register-file macros routed with no
fault.

Among earlier layouts on the former constraints, which the table no longer
holds, the smallest setup slacks at WC were those of
``ane_wform`` (145.9 ps on ``a2a76df``, 135.3 ps on ``644bf8b``) and
``ane_herm_inv`` (262.7 ps). On ``644bf8b`` the latest path of
``ane_wform`` ran between two stages of a reciprocal (``r_r[4]`` to
``r_r[5]`` of ``g_recip[1].u_recip_b``), as it did on ``ded16b7`` in
``u_recip_c``, and that logic did not change, so the 62 ps lost then was
the spread between two layouts. On ``644bf8b`` the hold repair of
``ane_wform`` inserts 3,486 buffers, 2,217 after the clock tree and 1,269
after global routing. The smallest hold slack at BC of those layouts was
that of ``ane_pkt_det`` (18.4 ps), at a data pin of its window delay line's
register-file macro.

Register-file macros
~~~~~~~~~~~~~~~~~~~~

The platform's register-file macro (``fakeregfile_128x64``, 8.36 by 33.6 um)
has its 210 signal pins on M4 along one long edge, one on every third track.
The macro's M4 supply bars begin 24 nm behind the pins and its M4
obstruction 0.1 um in, so a wire or via that reaches past a pin into the
macro comes within spacing of a supply bar or shorts it.

In the larger units the macro placer stood these macros end to end in
columns with about 10 um between columns, so that most pin edges faced the
back of the next macro and every pin of a column left through one narrow
channel. The router's faults were M4 spacing, end-of-line and short faults at
the pin edges. In ``ane_pilot_track``, for example, 760 of the 910 faults
midway through routing were M4 spacing faults against the macros' own
shapes, and all but 20 lay within 0.1 um of a pin edge. In ``ane_pkt_det``
the four macros stood apart and 3 faults were left.

``pnr/macro_place.tcl`` now places the register-file macros before the macro
placer runs, which then leaves them alone. The macros are paired back to
back, the first of a pair with its pins on the left and the second with its
pins on the right, and the pairs are spread evenly over the core in the grid
of columns and rows that gives the widest channels. Every pin edge therefore
faces a channel of standard cells and never another macro. Each macro is also
snapped so that its pins lie on M4 tracks and an M5 track runs 20 nm outside
its pin edge, which takes the pin's via. ``ane_llr_framer`` gets five columns
of pairs with channels of 23.1 um and 17.6 um between rows, and
``ane_pilot_track`` two columns with channels of 57.4 um.

The M3 grid (36 nm pitch) must also meet every pin edge the same way, and the
M5 snap alone does not see to that, because the M5 pitch is 48 nm. The
ingress buffer, which now holds 64 register-file macros, was the first unit
where this showed. Its first run with the pairs left 758 faults, every one
of them within 0.1 um of a pin edge, and all but five at 10 of its 32
right-facing macros (54 to 87 faults each). Those 10 had the nearest M3
track 7 nm inside the pin edge, and the other right-facing macros had it 5
or 17 nm outside. The faults were M4 spacing, end-of-line and short faults
between the pin's access and the macro's supply bars. The script therefore
moves the M5 track of each macro away from its partner, one pitch at a
time, until the M3 grid sits as it does in ``ane_llr_framer``, which routed
clean: the nearest M3 track 13 nm inside a left pin edge and 5 nm outside a
right one. This moves a macro by at most 96 nm. With it the ingress buffer
routed with no fault.

The table gives the router faults left at each attempt, each counted by
``make pnr``. The third and fourth attempts keep the utilization and density
of the second. The macro counts are those of the present RTL (``ane_fft`` had
51 at the first two attempts, and ``ane_ingress`` had no register-file macro
then).

.. list-table:: Router faults left in the units with register-file macros
   :header-rows: 1

   * - Unit
     - Register-file macros
     - First attempt (2 um halo, 45 %, 0.62)
     - Second attempt (10 um halo, 30 %, 0.45)
     - Third attempt (pairs)
     - Fourth attempt (pairs on the M3 grid)
   * - ``ane_ingress``
     - 64
     - -
     - -
     - 758
     - 0
   * - ``ane_pkt_det``
     - 4
     - 399
     - 3
     - 0
     - 0
   * - ``ane_pilot_track``
     - 10
     - 791
     - 661
     - 0
     - 0
   * - ``ane_llr_framer``
     - 35
     - 2,555
     - 3,786
     - 0
     - 0
   * - ``ane_fft``
     - 54
     - 5,235
     - 5,487
     - not run
     - 0
   * - ``ane_chest``
     - 112
     - about 9,000 (stopped)
     - 11,299
     - not run
     - 0
   * - ``ane_wform``
     - 8
     - not routed (stopped in hold repair)
     - 1,278
     - not run
     - 0

Every unit of the fourth attempt passes every criterion (table Layout
results). The largest, ``ane_chest``, gets its 112 macros in seven columns of
pairs with channels of 45.2 um and 23.4 um between rows on ``66bb766``
(45.1 um and 23.3 um on ``ded16b7``), ``ane_fft`` its 54
in five columns with channels of 45.8 um, and ``ane_wform`` its 8 in two
columns with channels of 115.4 um. Neither the estimator nor the weight
former holds one-port macros in the present RTL, so pairs beside one-port
macros have still not been tried. Of the units with one-port macros alone
(on ``fakeram7_2048x39``), ``ane_symbuf`` keeps the macro placer and
``ane_wstore`` has a placement of its own (section Weight store macros).

Two other changes were tried on the way and not kept. Snapping alone, with
the macro placer's arrangement and the M5 track 2 nm outside the pin edge,
raised the faults of ``ane_pkt_det`` at the fifth round of routing from 138
to 439, and the run was stopped there. A V4 keep-out over the strip between
the pin ends and the macro's obstruction gave ``ane_pilot_track`` no fault,
the same as without it. Note that the margin is not wide: a trial of the
pairs on ``ane_pilot_track`` on one core, with the first macro of each pair
48 nm further left, ended with 228 faults at the two macros whose pins face
the right edge of the core.

Weight store macros
~~~~~~~~~~~~~~~~~~~

The weight store keeps four RAMs (two banks, each with an even and an odd
half) of 960 words by 608 bits, and each RAM is 16 one-port macros
(``fakeram7_2048x39``, 20.33 by 166.6 um) side by side. A read takes the
same word from all four RAMs and picks one, so bit j of the record comes
from column j / 39 of every RAM. The SINR fields, which the multiply reads,
lie in columns 0 and 1. The macro has its pins on M4 along one long edge,
with the read data in the lowest 67.5 um, the write data above it and the
address and controls at the top.

``pnr/wstore_macros.tcl`` places the four macros of one column as a group
around a channel of standard cells, before the macro placer runs, which then
leaves them alone. The two halves face each other across the channel and
the two banks stand one above the other. The lower bank is mirrored top to
bottom, so the read data of both rows meet at the row boundary, where the
group's muxes and ``rec_r`` flops sit. Across the core stand 16 columns of
macros, the outer two with their backs on the core edge and the others back
to back in pairs, which leaves 8 channels of 46.2 um. Each channel serves
two groups, one in the lower two rows and one in the upper two, and the two
blocks of rows are 16.4 um apart. Columns 0 and 1 take the two middle
channels of the lower block, so the multiply sits between them. The pins
are snapped as for the register-file macros, onto M4 tracks and with an M5
track 20 nm outside the pin edge.

``pnr/wstore_pins.tcl`` runs just before the pin placer. It keeps the read
record and the write data of both lanes, bit by bit, on the core edge next
to the group that holds the bit, between the outer edges of the group's
macros (up to 117 ports in about 87 um). The control and address ports are
left to the pin placer. The address and enables of each RAM still run
across the whole die, and after global placement they are the worst paths,
from the tone of ``i_wwr`` to the address pins of a macro in the far
corner.

.. list-table:: Weight store layout attempts (``make pnr PNR_UNIT=ane_wstore``)
   :header-rows: 1

   * - Figure
     - First attempt (macro placer)
     - Second attempt (column groups)
   * - RTL
     - ``a2a76df``
     - ``66bb766``
   * - Setup slack after global placement (ps)
     - -13,095.2 (rerun on ``66bb766``)
     - 587.9
   * - Setup WC after layout (ps)
     - -6266.7
     - 673.3
   * - Hold BC after layout (ps)
     - 34.9
     - 23.6
   * - Cells after layout
     - 50,534
     - 18,696
   * - Router DRC
     - 0
     - 0
   * - Equivalence
     - equivalent
     - equivalent
   * - Run time (min)
     - 15
     - 4

Fine-timing split
-----------------

Commit ``88b0ec2`` split the fine-timing unit into ``ane_fine_timing``,
``ane_fine_metric``, ``ane_fine_energy`` and ``ane_fine_cfo``, with no change
of behaviour intended. The flow's equivalence checker gave no answer on the
split within its budget, so we prove it with Yosys's equivalence passes.
``make equiv-fine-timing`` takes the former single module from git and runs
the two proofs below. It is not part of CI.

Both versions are read with the shared blocks (``ane_ltf_ref``,
``ane_ltf_corr``, ``ane_cordic_vec``, ``ane_cmul`` and ``ane_delay``) as
black boxes, because they are the same files on both sides. The three new
modules are flattened into the top and their instance prefix is stripped, so
every register of the former module finds a partner of the same name. The
metric pair is the one exception. The former module keeps it in an unpacked
array and the split in a packed one, so its two halves are paired
crosswise. ``equiv_struct`` then pairs the black-box instances whose
parameters and inputs agree, and ``equiv_simple`` proves every paired
signal from the paired signals of the same and the previous cycle. The result
is therefore unbounded. It holds in every cycle from any start in which the
paired registers agree, reset included. The shared blocks themselves are not
compared, and the assertions are left out as in synthesis.

Commit ``a52860e`` later changed on purpose when the second label confirms a
peak. The second proof therefore patches that one line into the former module
before it compares, so any other change since the split fails it. Without the
patch the present split differs at exactly that signal (``second_seen``),
which also shows that the flow finds a real difference.

.. list-table:: Equivalence of the fine-timing split
   :header-rows: 1

   * - Target
     - Compared
     - Result
     - Run time
   * - ``equiv-fine-timing-split``
     - the split of ``88b0ec2`` against the module of ``88b0ec2^``
     - proved, unbounded, 8,828 points including all 68 output bits
     - 134 s
   * - ``equiv-fine-timing-present``
     - the present split against the module of ``88b0ec2^`` with the
       confirmation line of ``a52860e``
     - proved, unbounded, 8,828 points including all 68 output bits
     - 130 s

A target passes only when every point is proved and every output bit was
compared. An unproved point, or a run past its budget (``EQUIV_BUDGET_S``,
1200 s), fails it.

Channel updater proof
---------------------

``make pnr`` proves the channel updater against its RTL from a reset
(section Results). Before that was found, ``make equiv-chan-update``
was written as an open-tool stand-in. It is kept outside CI and is
described here as run.

``make equiv-chan-update`` compares the RTL of ``ane_chan_update`` with
the synthesis netlist that ``make pnr`` or ``make synth-netlist
SYN_TOP=ane_chan_update`` left in the synthesis folder, using Yosys and
ABC. It has not passed.

Yosys reads the RTL as synthesis does, without the assertions, and the
netlist with the functions of the ASAP7 cells. Both are flattened, and the
eight register-file macros become ports on both sides, so they are compared
at their pins as the checker does. Every register powers up as 0, and one
reset cycle, with the other inputs unknown and the unknowns then set to 0,
gives the start state. The reset cycle is needed because synthesis keeps
the delay line's read pointer as the write pointer plus a constant, which
holds only after a reset. The library's flip-flops store the complement of
D, so the netlist powers up with all ones, and the script refuses a netlist
with any other kind of flip-flop. ABC's ``dsec`` then checks that both
sides agree at every output and macro pin in every cycle from that state,
for any inputs, later resets included. It pairs the ports by name, so the
script first checks that both sides have the same port names. A pass needs
``Networks are equivalent`` within ``EQUIV_BUDGET_S`` (1800 s). Note that
the claim is narrower than the checker's, because it starts from one
power-up state, so a register without reset is compared only from 0.

A first try of the same steps by hand, which powered the netlist up with
all zeros (ones in the RTL's terms), failed within a second at the read address pins of the
macros, so the method does find a difference in the start state.

.. list-table:: Equivalence of the channel updater
   :header-rows: 1

   * - Target
     - Compared
     - Result
     - Run time
   * - ``equiv-chan-update``
     - the synthesis netlist of ``da86968`` (114,062 cells) against its RTL,
       all 607 output bits and 1,168 macro input pins
     - no answer, stopped by the budget after 1,860 s in ``dsec``, peak
       3.3 GB
     - 40 min

The miter holds 41,305 registers and 1.35 million AND nodes. A separate
run of ``dsec`` with both retiming steps turned off (``-r -m``) reduced it
to 38,664 registers in 37 s and then gave nothing more in the 31 minutes
until it was stopped. Where the time went was not traced. The likely
place is the products of the error and step stages, because the netlist's multipliers
share few inner signals with the array multipliers that Yosys builds from
the RTL, and the first attempt's checker also left bits of the step
products undecided.

Implementation
==============

Synthesis
---------

The whole block is synthesized flat for ASAP7 at the slow corner (RVT
cells, SS libraries) against the one constraint file ``syn/ane_ofdmrx.sdc``,
and the netlist is then timed with static timing analysis at two corners:
setup at the slow corner (SS) and hold at the fast corner (FF). ``make synth``
runs all three steps and ``syn/check_reports.py`` reads the reports. It fails
on a missing report, a line it cannot parse or a negative slack, and it
writes the figures to ``$(BUILD)/synth/ane_ofdmrx/figures.txt``. Which tool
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
       200 ps ideal latency before clock tree synthesis
   * - Virtual clock ``clk_io`` for the port budgets
     - 2777 ps, 200 ps source latency
   * - Input delay, every input but ``i_clk``
     - 500 ps maximum, 50 ps minimum
   * - Output delay, every output
     - 500 ps maximum, -20 ps minimum
   * - Reset ``i_rst_n``
     - timed as a data input with the input budget
   * - Slew limit, whole design
     - 320 ps, the libraries' own default
   * - Timing exceptions
     - none

The reset is synchronous, so it reaches the flops only at their data pins
and is timed like any other input. The three readies are driven from flops
(see the interface page, section Reset), so no path runs from ``i_rst_n`` to
an output port. The port budgets leave a neighbour on the same clock 500 ps
for its clock-to-output time, logic and wire. They are given on the virtual
clock, whose latency stands for the clock tree in front of the neighbours'
flops. Without it, a unit laid out as its own top sees its inputs 50 ps after
the edge at the clock port while its own flops sit behind the tree, and every
input path needs hold buffers. Before clock tree synthesis ``clk`` carries
the same latency, so the two clocks are aligned until the real tree is
built. The minimum delays model the
fastest clock-to-output time of a neighbour's flop at the fast corner and a
20 ps hold requirement at the receiving flop.

Memories
~~~~~~~~

Every RAM wrapper over 4,096 bits is built from the platform's fakeram
macros (one-port ``fakeram7`` and the 1R1W ``fakeregfile``), and the smaller
arrays stay flops. Synthesis refuses any inferred memory above 4,096 bits,
and the check script fails if one is reported.

Results
~~~~~~~

The figures below were measured by ``make synth`` on the full-size block at
commit ``ae3c132`` (synthesis on four threads and both timing runs took
15 minutes on a shared eight-core machine).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells (registers)
     - 1,548,191 (241,119)
   * - Cell area
     - 418,756 um2, macros included
   * - Macros
     - 266: 45 ``fakeram7_2048x39`` and 221 ``fakeregfile_128x64``
   * - Memory bits in macros
     - 5,404,672
   * - Arrays kept as flops
     - 15 arrays, 13,554 bits (the largest 2,816 bits)
   * - Setup slack, estimate of synthesis (SS)
     - -42 ps, in ``u_chest.u_noise`` (gain product of a rotating CORDIC,
       ``u_derot.g_ant[2].u_rot.y_r`` to ``y_prod_r``)
   * - Setup slack, static timing at SS
     - -871.8 ps (TNS -405,936 ps), in ``u_chest.u_ltf`` (``z_re_r`` to
       ``z_now_re_r``)
   * - Hold slack, static timing at FF
     - -4.9 ps (TNS -139 ps), from ``u_chest.hrec_r`` to the data pins of the
       ``u_wform.u_h_delay`` macros
   * - Pins over the libraries' slew limit (320 ps)
     - 15,114 at SS, 5,411 at FF

None of the three timing figures meets the clock, so ``make synth`` fails at
this commit. The misses are written down here with the paths that hold them.

The estimate of synthesis includes its model of the layout (wires, clock
tree, port buffers and the buffer trees that layout builds). It misses by
42 ps (1.5 %), which synthesis itself reports as within the 3 % by which
layouts part from its estimate. Its latest path moves from run to run: at
commit ``15ba0bd`` it met by 18 ps with the latest path in the Schur stage
of the inverter, at ``4cf105e`` it missed by 3 ps in the same place, and the
Schur stage's four-term sum was then split over two cycles (``ae3c132``,
with no change to the inverter's latency). The run after that shows the
CORDIC gain product above as the latest path. Earlier, the demapper's
saturation count missed by 1,501 ps and was rebuilt as one sum of masked
flags.

The static timing of the same netlist, before layout, has an ideal clock
and no wire parasitics. Synthesis of a design this large leaves most buffer
trees and the sizing of wide nets to layout, so 15,114 pins at the slow
corner are over the libraries' slew limit and paths through them are slow.
The worst path, in the LTF unit of the channel estimator, is a chain of
about 30 two-input gates built as a ripple by synthesis, and the next ones
start at a tone register of the LTF unit whose nets of 11 to 15 readers are
driven by small cells, before the 32-bit tone-phase product of the
derotator. Without the ``set_max_transition`` limit in the constraints, the
netlist of commit ``c9abbd9`` had a worst setup slack of -3,359 ps and
158,527 pins over the limit.

The hold misses are all at data pins of the ``fakeregfile`` macros, whose
library gives a flat hold time of 50 ps at every corner. A register that
writes such a macro through a single inverter arrives 45 ps after the edge.
Layout inserts hold buffers there.

The layout results, after repair, are in the Layout section.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gatesim`` runs the netlist of the block with the ASAP7 cell models of
the flow's platform folder, in zero delay, and the macro models of
``rtl/macro_models``. It is not part of CI. It runs two testbenches.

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

The netlist is wrapped under the block's own name
(``dv/gate/ane_ofdmrx_gates_wrap.sv``). The weight-pass flag that the
top-level testbench probes inside the block has no port, so the wrapper ties
it to zero and the requirement targets are not measured at gate level.

Measured on the netlist of commit ``15ba0bd``, both runs pass (the
netlists of later commits were not simulated). The reset
check takes under a minute. The PPDU case runs 28,692 cycles at 44 cycles a
second, and the whole ``make gatesim`` took 11 minutes on a shared machine
(the same case takes 10 seconds on the RTL).

Layout
------

The block is laid out unit by unit. Its 17 units come to about 1.48 million
cells after synthesis (the sum of the table below), far past the 40,000
cells up to which the requirements expect a layout of the whole block, so
each unit that the top instantiates is laid out as its own top. The flow
here takes every unit at its full size (up to 372,000 cells in
``ane_fine_timing``), so no unit was reduced or split. All units share one
flow configuration (``pnr/config.mk``) and the block's one SDC
(``syn/ane_ofdmrx.sdc``), which finds its ports by ``all_inputs`` and
``all_outputs`` and so serves a unit as well as the block. The top's own
debug-tap register and the wiring between the units are not laid out.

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
     - WC (SS, 0.63 V, 100 C) for optimization and setup, BC (FF, 0.77 V,
       25 C) for hold
   * - Clock and ports
     - as in the SDC, every port with a minimum and a maximum delay
   * - Core utilization, placement density
     - 45 % and 0.62 (``ane_wform`` 30 % and 0.45, ``ane_chest`` 35 %, neither
       run at these settings yet)
   * - Macro halo
     - 2 um, and 10 um in units with register-file macros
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
   * - no negative setup slack at WC and no negative hold slack at BC, on
       the parasitics extracted from the routed layout
     - ``6_checks.rpt``
   * - every port but the clock has a minimum and a maximum delay, and no
       endpoint is unconstrained
     - ``6_final.sdc`` against the ports of ``6_final.v``, and
       ``check_setup`` in ``6_checks.rpt``
   * - both proofs end with exit code 0 (no answer is a failure)
     - ``equiv/rtl/exit_code`` and ``equiv/layout/exit_code``

Results
~~~~~~~

Every figure below was measured by ``make pnr`` on a shared machine, with
the RTL of the working tree at the time of each run. Area counts standard
cells and macros, and the cell count leaves out fill and tap cells. The
whole set took about two hours with two units at a time.

.. list-table:: Layout results (``make pnr``)
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Area (um2)
     - Utilization
     - Cells after layout
     - Macros
     - Setup WC (ps)
     - Hold BC (ps)
     - Router DRC
     - Equivalence
     - Result
   * - ane_ingress
     - 7,939
     - 18,483
     - 46 %
     - 10,436
     - 5
     - 567.5
     - -7.0
     - 0
     - equivalent
     - fail: hold slack -7.01 ps at BC
   * - ane_pkt_det
     - 19,247
     - -
     - -
     - -
     - -
     - -
     - -
     - 399
     - not run
     - fail: router gave up (4 register-file macros)
   * - ane_fine_timing
     - 371,959
     - 51,401
     - 47 %
     - 391,336
     - 0
     - 330.7
     - 21.3
     - 0
     - equivalent
     - pass
   * - ane_feeder
     - 25,449
     - 4,360
     - 49 %
     - 29,267
     - 0
     - 487.0
     - 14.9
     - 0
     - equivalent
     - pass
   * - ane_fft
     - 97,220
     - -
     - -
     - -
     - -
     - -
     - -
     - 5,017
     - not run
     - fail: router gave up, 5,235 faults at the second try, most of them M4 spacing at the pins of its 51 register-file macros
   * - ane_symbuf
     - 1,645
     - 27,895
     - 46 %
     - 5,569
     - 8
     - 1017.1
     - 31.4
     - 0
     - equivalent
     - pass
   * - ane_chest
     - 145,803
     - -
     - -
     - -
     - -
     - -
     - -
     - about 9,000
     - not run
     - fail: router stopped near 9,000 M4 spacing faults by its 112 register-file macros (first try, 2 um halo)
   * - ane_gram
     - 70,203
     - 10,051
     - 49 %
     - 77,698
     - 0
     - 355.2
     - 12.2
     - 0
     - equivalent
     - pass
   * - ane_herm_inv
     - 194,001
     - 28,582
     - 48 %
     - 213,656
     - 0
     - 205.5
     - 16.6
     - 0
     - equivalent
     - pass
   * - ane_wform
     - 308,288
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - not run
     - fail: stopped in clock-tree hold repair at -286 ps of hold after 42,707 hold buffers
   * - ane_wstore
     - 4,689
     - 111,004
     - 46 %
     - 18,800
     - 32
     - 932.4
     - 24.8
     - 0
     - equivalent
     - pass
   * - ane_detector
     - 42,918
     - 6,446
     - 49 %
     - 48,101
     - 0
     - 475.6
     - 14.6
     - 0
     - equivalent
     - pass
   * - ane_pilot_track
     - 65,720
     - -
     - -
     - -
     - -
     - -
     - -
     - 791
     - not run
     - fail: router gave up (10 register-file macros)
   * - ane_demapper
     - 79,896
     - 10,528
     - 48 %
     - 87,494
     - 0
     - 344.9
     - 10.2
     - 0
     - equivalent
     - pass
   * - ane_llr_framer
     - 35,660
     - -
     - -
     - -
     - -
     - -
     - -
     - 2,555
     - not run
     - fail: router gave up (35 register-file macros)
   * - ane_sequencer
     - 7,726
     - 1,480
     - 63 %
     - 12,922
     - 0
     - 974.1
     - 22.1
     - 0
     - equivalent
     - pass
   * - ane_csr
     - 2,050
     - 327
     - 62 %
     - 3,049
     - 0
     - 1047.7
     - 25.9
     - 0
     - equivalent
     - pass


``ane_fine_timing`` was laid out with the constraints as they stood before
the port delays moved to the virtual clock ``clk_io``, and was not run again.
The row of ``ane_herm_inv`` is of its first run, before that change and
before its Schur stage took its four product terms in two stages; its second
run, on the present constraints and RTL, is given below. ``ane_demapper`` and ``ane_gram`` missed hold at BC by
4 and 6 ps at a 10 ps repair margin and pass at the 30 ps margin above.

Three problems remain open after two attempts at each failing unit. Every
unit with the platform's register-file macro (``fakeregfile_128x64``) failed
to route clean: ``ane_fft``, ``ane_chest``, ``ane_llr_framer``,
``ane_pilot_track``, ``ane_pkt_det`` and ``ane_wform``. The macro has all its
pins on M4 along one edge, one per track, and its M4 obstruction starts
0.1 um from them. At a 2 um halo the router left M4 spacing faults at its
pins, and a 10 um halo did not help: the FFT still had 4,014 of them, and the
smaller units stopped on spacing and end-of-line faults beside the macros.
The router gives up after a few rounds when the count stops falling. Every
unit without that macro passed, apart from one output hold miss.

The second attempt gave every unit with the macro 30 % utilization and 0.45
placement density (``pnr/config.mk``), which helped the small units and not
the large ones. The table gives the router faults left at each attempt, as
``make pnr BUILD=build/pnr2`` counted them for the second.

.. list-table:: Router faults left in the units with register-file macros
   :header-rows: 1

   * - Unit
     - Register-file macros
     - First attempt
     - Second attempt
   * - ``ane_pkt_det``
     - 4
     - 399
     - 3
   * - ``ane_pilot_track``
     - 10
     - 791
     - 661
   * - ``ane_llr_framer``
     - 35
     - 2,555
     - 3,786
   * - ``ane_fft``
     - 51
     - 5,235
     - 5,487
   * - ``ane_chest``
     - 112
     - about 9,000 (stopped)
     - 11,299
   * - ``ane_wform``
     - yes
     - not routed (stopped in hold repair)
     - 1,278

A clean route of these units needs room at the macro's pin edge that the
floorplan does not give today, for example macros placed with their pin
edges apart and a channel kept free of standard cells in front of the pins,
or a memory wrapper that uses the one-port macros, which route clean in the
symbol buffer and the weight store.

The second problem is hold at the output ports. The virtual clock ``clk_io``
carries the same 200 ps of latency at both corners, while a unit's own clock
tree is about 100 ps at BC, so every flop-to-output path needs about 120 ps of
added delay at BC, and ``ane_ingress`` stays 7 ps short on one output
(``rd_data_r[8]`` to ``o_rd_data[8]``) at both attempts.

The third is ``ane_wform``. Its first run, under the older constraints, was
stopped in the clock-tree hold repair with 42,707 hold buffers and -286 ps of
hold, at a clock-tree skew of 314 ps. The second run, under the present
constraints and the lower density, passed hold repair and stopped in
detailed routing with 1,278 faults at its register-file macros.

``ane_herm_inv`` was laid out again in the second run with the present
constraints and the RTL with the two-stage Schur sum, and passes: 215,289
cells after layout, 28,669 um2, 48 % utilization, setup +192.2 ps at WC,
hold +4.1 ps at BC, no router fault, equivalent to its RTL.

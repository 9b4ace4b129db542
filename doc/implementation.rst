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

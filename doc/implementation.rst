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
     - 2777 ps (360 MHz, rounded down so that the clock is never relaxed)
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
for its clock-to-output time, logic and wire. The minimum delays model the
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
commit ``15ba0bd`` (synthesis on four threads and both timing runs took
20 minutes on a shared eight-core machine).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells (registers)
     - 1,514,051 (240,834)
   * - Cell area
     - 415,844 um2, macros included
   * - Macros
     - 266: 45 ``fakeram7_2048x39`` and 221 ``fakeregfile_128x64``
   * - Memory bits in macros
     - 5,404,672
   * - Arrays kept as flops
     - 15 arrays, 13,554 bits (the largest 2,816 bits)
   * - Setup slack, estimate of synthesis (SS)
     - +18 ps, in ``u_herm_inv.u_schur`` (``f_off_p_r`` to ``f_off_r``)
   * - Setup slack, static timing at SS
     - -753.5 ps (TNS -104,384 ps), in ``u_chest`` (``u_ltf.tone_s3_r`` to
       ``u_mimo.u_derot.tone_phase_r``)
   * - Hold slack, static timing at FF
     - -4.7 ps (TNS -52 ps), from ``u_chest.hrec_r`` to the data pins of the
       ``u_wform.u_h_delay`` macros
   * - Pins over the libraries' slew limit (320 ps)
     - 15,206 at SS, 6,660 at FF

Before layout the clock is ideal and the static timing has no wire
parasitics. The setup estimate of synthesis includes its model of the
layout (wires, clock tree and port buffers) and of the buffer trees that
layout builds, and it meets the clock. The static timing of the same
netlist does not, for two reasons that layout repairs.

Synthesis of a design this large leaves most buffer trees and the sizing of
wide nets to layout, so 15,206 pins at the slow corner are over the
libraries' slew limit, and paths through them are slow. The worst path starts
at a tone register of the LTF unit and crosses four nets of 11 to 15 readers,
each driven by a small cell (about 1.8 ns together), before the 32-bit
product of the tone phase in the derotator of the MIMO pass. Without the
``set_max_transition`` limit in the constraints, the netlist of an earlier
commit (``c9abbd9``) had a worst setup slack of -3,359 ps and 158,527 pins
over the limit. The limit costs 0.1 % in area, but synthesis still leaves
most of these trees to layout.

The hold misses are all at data pins of the ``fakeregfile`` macros, whose
library gives a flat hold time of 50 ps at every corner. A register that
writes such a macro through a single inverter arrives 45 ps after the edge.
Layout inserts the hold buffers.

Both misses therefore stand for ``make synth`` and ``syn/check_reports.py``
reports them as failures. The layout results, after repair, are in the
Layout section.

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

Measured on the netlist of commit ``15ba0bd``, both runs pass. The reset
check takes under a minute. The PPDU case runs 28,692 cycles at 44 cycles a
second, and the whole ``make gatesim`` took 11 minutes on a shared machine
(the same case takes 10 seconds on the RTL).

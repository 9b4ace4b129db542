# Aneto-OFDMRX constraints: one 360 MHz clock, times in ps
# The same file serves the whole block and any unit built or laid out as its
# own top, so ports are found by all_inputs, all_outputs and name patterns.

# Clock
# 2777 ps is just under 1/360 MHz, so the clock is never relaxed by rounding.
set clock_period 2777
set clock_port [get_ports i_clk]
create_clock -name clk -period $clock_period $clock_port

# Zero ideal latency, on purpose. Synthesis then takes the clock as given
# rather than estimating a tree, and before the tree is built static timing
# sees the same clock at the registers and at the reference pin below. Static
# timing gives an input's reference pin the source latency only, so any other
# ideal latency would move every input against the registers.
set_clock_latency 0 [get_clocks clk]

# Port reference
# The neighbours' flops hang on the same clock tree as ours, so every port
# delay counts from the clock's arrival at one of our own registers
# (-reference_pin) and follows the tree at each corner. A virtual clock cannot
# do that, because its source latency is the same at every corner while a
# unit's tree is about 200 ps at the slow corner and about 100 ps at the fast
# one. With 200 ps on a virtual clock every output path needed some 120 ps of
# hold buffers at the fast corner, and the ingress buffer still missed hold by
# 7 ps. Port delays on the clock itself, without a reference pin, count from
# the clock port, so every input needs hold buffers as deep as the tree (the
# weight former's hold repair stopped at -286 ps after 42,707 buffers). The
# registers of a unit share one balanced tree, so any one of them serves as
# the reference.
# A unit without registers (the MMSE lane mux) has only paths from an input
# to an output, whose two budgets count from the same edge, so there the
# delays count from the clock port.
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
set reference [expr {[llength $reference_pin] ? [list -reference_pin $reference_pin] : {}}]

# Port budgets
# Neighbours launch and capture on the same clock, from and into flops.
# The maximum leaves them 500 ps of the period for clock-to-output, logic and
# wire; the minimum is their fastest clock-to-output at the fast corner on the
# input side and a 20 ps hold at the receiving flop on the output side.
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min -20

# Inputs: AXIS samples, soft-bit and report ready, header request ready and
# response, APB, instance ID, and the reset
set data_inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay -clock clk {*}$reference -max $input_delay_max $data_inputs
set_input_delay -clock clk {*}$reference -min $input_delay_min $data_inputs

# Each input is driven by a small ASAP7 RVT buffer in the neighbour, so its
# slew grows with the load that we hang on it and layout must buffer a wide
# fan-out. The buffer's own delay adds to the input delays above.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Outputs: sample ready, soft bits, header request and response ready,
# reports, debug tap, APB read data and response, IRQ
set data_outputs [all_outputs]
set_output_delay -clock clk {*}$reference -max $output_delay_max $data_outputs
set_output_delay -clock clk {*}$reference -min $output_delay_min $data_outputs

# Each output drives 5 fF, about 25 um of signal wire (0.17 fF/um in the
# platform's RC) to the neighbour and the input of one of its ASAP7 flops or
# buffers (0.5 fF).
set_load 5 $data_outputs

# Reset
# The reset is synchronous and reaches flops at their data pins only, so it
# is one of the data inputs above, with their budget and driving cell.
# Its wide net is buffered like that of any other input.

# Design rules
# The libraries' own slew limit, given for the whole design so that synthesis
# sizes and buffers wide nets before layout rather than leaving them to repair.
set_max_transition 320 [current_design]

# Exceptions
# None: every path, the instance ID strap and the APB included, is a
# single-cycle path on clk.

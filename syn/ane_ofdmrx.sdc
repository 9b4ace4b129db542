# Aneto-OFDMRX constraints: one 360 MHz clock, times in ps
# The same file serves the whole block and any unit built or laid out as its
# own top, so ports are found by all_inputs, all_outputs and name patterns.

# Clock
# 2777 ps is just under 1/360 MHz, so the clock is never relaxed by rounding.
set clock_period 2777
set clock_port [get_ports i_clk]
create_clock -name clk -period $clock_period $clock_port

# Neighbours' clock
# Port budgets are given on a virtual clock of the same period whose source
# latency stands for the clock tree in front of the neighbours' flops. Without
# it, a unit laid out as its own top sees its inputs 50 ps after the edge at
# the clock port while its flops sit behind 170 ps or more of tree, and every
# input path needs hold buffers. The same latency goes on clk as an ideal
# network latency, which applies before clock tree synthesis only, so the
# two clocks stay aligned until the real tree is built.
set clock_tree_latency 200
create_clock -name clk_io -period $clock_period
set_clock_latency -source $clock_tree_latency [get_clocks clk_io]
set_clock_latency $clock_tree_latency [get_clocks clk]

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
set_input_delay -clock clk_io -max $input_delay_max $data_inputs
set_input_delay -clock clk_io -min $input_delay_min $data_inputs

# Outputs: sample ready, soft bits, header request and response ready,
# reports, debug tap, APB read data and response, IRQ
set data_outputs [all_outputs]
set_output_delay -clock clk_io -max $output_delay_max $data_outputs
set_output_delay -clock clk_io -min $output_delay_min $data_outputs

# Reset
# The reset is synchronous and reaches flops at their data pins only, so it is
# timed as a data input with the port budget above. It gets no driving cell
# because its net stays unbuffered until placement, where it is buffered.
set reset_port [get_ports -quiet i_rst_n]
if {[llength $reset_port] > 0} {
  set_input_delay -clock clk_io -max $input_delay_max $reset_port
  set_input_delay -clock clk_io -min $input_delay_min $reset_port
}

# Design rules
# The libraries' own slew limit, given for the whole design so that synthesis
# sizes and buffers wide nets before layout rather than leaving them to repair.
set_max_transition 320 [current_design]

# Exceptions
# None: every path, the instance ID strap and the APB included, is a
# single-cycle path on clk.

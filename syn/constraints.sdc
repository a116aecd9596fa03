# Gromwell-L2 timing constraints

# Times are in ps, the unit of the ASAP7 cell libraries
set clock_period 2083.0
set clock_port [get_ports i_clk]

# Define the core clock (480 MHz)
create_clock -name i_clk -period $clock_period $clock_port

# Time the ports against the registers outside, which hang on the same clock
# tree as ours. Virtual clocks of the same period stand for them and carry
# the insertion delay of that tree as source latency, which, unlike a network
# latency, survives clock tree synthesis. Until the tree is built, i_clk has
# the same value as ideal latency, so the value below cancels and is only a
# nominal one. The layout's post-clock-tree hook and the sign-off then set the
# latency from the tree that was built (port_latency.tcl). The hold check of
# the outputs has a clock of its own, output_hold_clk, because repair takes
# one latency for all corners and that check needs the fast corner's, where
# every other port check needs the slow corner's.
set tree_latency 300.0
create_clock -name port_clk -period $clock_period
create_clock -name output_hold_clk -period $clock_period
set_clock_latency $tree_latency [get_clocks i_clk]
set_clock_latency -source $tree_latency [get_clocks {port_clk output_hold_clk}]

# Leave room for jitter, for the skew that the ideal clock of synthesis omits,
# and for the skew between our registers and those outside
set_clock_uncertainty -setup 60.0 [get_clocks {i_clk port_clk output_hold_clk}]
set_clock_uncertainty -hold 20.0 [get_clocks {i_clk port_clk output_hold_clk}]

# Budget the ports as 30 % of the period for the logic outside. For hold, an
# input changes no earlier than 5 % of the period after the edge (the
# neighbour's clock-to-output delay and a short wire), and the register that
# takes an output is given no hold time of its own, so the output minimum is
# zero.
set data_inputs [delete_from_list [all_inputs] $clock_port]
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min 0.0

set_input_delay -clock port_clk -max $input_max $data_inputs
set_input_delay -clock port_clk -min $input_min $data_inputs
set_output_delay -clock port_clk -max $output_max [all_outputs]
set_output_delay -clock output_hold_clk -min $output_min -add_delay [all_outputs]

# Model the neighbouring drivers and loads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset reaches every register through one unbuffered net until the
# placer's repair step builds its tree. Leave it untimed until then. The
# layout's pre-clock-tree hook times it from that point on, and synthesis times
# it throughout, because its layout estimate buffers the net.
set_false_path -from [get_ports i_rst_n]

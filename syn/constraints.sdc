# Gromwell-L2 timing constraints

# Times are in ps, the unit of the ASAP7 cell libraries
set clock_period 2083.0
set clock_port [get_ports i_clk]

# Define the core clock (480 MHz)
create_clock -name i_clk -period $clock_period $clock_port

# Leave room for jitter and for skew that the ideal clock of synthesis omits
set_clock_uncertainty -setup 60.0 [get_clocks i_clk]
set_clock_uncertainty -hold 20.0 [get_clocks i_clk]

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

set_input_delay -clock i_clk -max $input_max $data_inputs
set_input_delay -clock i_clk -min $input_min $data_inputs
set_output_delay -clock i_clk -max $output_max [all_outputs]
set_output_delay -clock i_clk -min $output_min [all_outputs]

# Model the neighbouring drivers and loads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset reaches every register through one unbuffered net until the
# placer's repair step builds its tree. Leave it untimed until then. The
# layout's pre-clock-tree hook times it from that point on, and synthesis times
# it throughout, because its layout estimate buffers the net.
set_false_path -from [get_ports i_rst_n]

# Reset timing after placement

# Take the reset exception back once the placer has buffered the net
unset_path_exceptions -from [get_ports i_rst_n]
puts "reset_timing: i_rst_n is timed from clock tree synthesis on"

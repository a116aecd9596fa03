# Port latency after clock tree synthesis

source [file join [file dirname [info script]] port_latency.tcl]

# Measure the tree at each corner
set insertion {}
foreach corner $::env(CORNERS) {
  set report $::env(REPORTS_DIR)/cts_latency_$corner.rpt
  lassign [tree_insertion $corner $report] early late middle
  puts "cts_latency: i_clk reaches the registers at $corner from $early to $late ps,\
    insertion delay $middle ps"
  dict set insertion $corner $middle
}
set slow [tcl::mathfunc::max {*}[dict values $insertion]]
set fast [tcl::mathfunc::min {*}[dict values $insertion]]

# Repair takes one latency for every corner. Use the slow corner's, where
# setup is at stake, but give the hold check of the outputs the fast
# corner's, since the slow value would pad every output at the fast corner.
# Input hold at the fast corner and output hold at the slow corner then read
# better than they are, so the sign-off times each corner with its own tree.
set_port_latency $slow $fast
puts "cts_latency: port latency $slow ps, $fast ps for output hold"

# Repair setup and hold under that latency. The flow's own repair of this
# stage runs before this hook, so config.mk turns it off and it runs here.
repair_timing_helper
detailed_placement
check_placement -verbose

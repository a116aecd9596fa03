# Sign-off figures of a routed block

# Load the routed block with its extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# Read the procs that set the latency of the ports' virtual clocks
source [file join [file dirname $::env(SDC_FILE)] port_latency.tcl]

# Report the worst slack of each corner and side, over all path groups. Each
# corner times its ports against its own clock tree: the virtual clocks take
# the insertion delay of i_clk at that corner.
foreach corner $::env(CORNERS) {
  set latency_report $::env(REPORTS_DIR)/signoff_${corner}_latency.rpt
  lassign [tree_insertion $corner $latency_report] early late insertion
  set_port_latency $insertion $insertion
  puts "signoff: insertion $corner $insertion $early $late"
  foreach side {max min} {
    set file $::env(REPORTS_DIR)/signoff_${corner}_${side}
    report_checks -path_delay $side -corner $corner -format slack_only > $file.txt
    report_checks -path_delay $side -corner $corner -group_path_count 1 > $file.rpt
    report_checks -path_delay $side -corner $corner -group_path_count 20 -endpoint_path_count 1 \
      -format end > ${file}_endpoints.rpt
    report_checks -path_delay $side -corner $corner -group_path_count 20 -endpoint_path_count 1 \
      -fields {fanout cap slew} > ${file}_paths.rpt
    set channel [open $file.txt r]
    set text [read $channel]
    close $channel
    set slack none
    foreach {line group value} [regexp -all -inline -line {^(\S+)\s+(-?[0-9.]+)\s*$} $text] {
      if { $slack eq "none" || $value < $slack } { set slack $value }
    }
    puts "signoff: slack $corner $side $slack"
  }
}

# Count signal nets with several pins and no routed wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] ni {SIGNAL CLOCK RESET} } { continue }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
    if { $unrouted <= 10 } { puts "unrouted net [$net getName]" }
  }
}
puts "signoff: unrouted $unrouted"

# Check the wires for opens and dead ends
puts "signoff: wiring_faults [check_wiring]"

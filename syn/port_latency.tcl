# Clock latency of the ports

# Measure when i_clk reaches the register clock pins at one corner: the
# earliest and latest arrival and, as the insertion delay, their middle.
# The report is kept in the given file.
proc tree_insertion { corner report } {
  report_clock_latency -clocks [get_clocks i_clk] -scenes $corner > $report
  set channel [open $report r]
  set text [read $channel]
  close $channel
  set pattern {rise -> rise\n(?:.*\n)*?\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$}
  if { ![regexp -line $pattern $text -> early late] } {
    error "port_latency: no latency of i_clk at corner $corner in $report"
  }
  return [list $early $late [format %.2f [expr { ($early + $late) / 2.0 }]]]
}

# Give the virtual clocks of the ports their source latency: one value for
# every port check but the hold of the outputs, and one for that
proc set_port_latency { latency output_hold_latency } {
  set_clock_latency -source $latency [get_clocks port_clk]
  set_clock_latency -source $output_hold_latency [get_clocks output_hold_clk]
}

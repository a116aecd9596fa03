# Gromwell-L2 synthesis

# Read a setting that tools/synth.sh passes in the environment
proc setting { name { default "" } } {
  if { [info exists ::env($name)] && [string trim $::env($name)] ne "" } {
    return [string trim $::env($name)]
  }
  if { $default eq "" } { error "synth.tcl: $name is not set" }
  return $default
}

set top [setting GW_TOP]
set out [setting GW_OUT]
file mkdir $out
puts "synth: $top with [setting GW_PARAMS none] into $out"

# Read the cells, their views and the wire values
set_thread_count [setting GW_THREADS 1]
read_liberty -dont_use [setting GW_DONT_USE] {*}[setting GW_LIBS]
read_lef -tech [lindex [setting GW_LEFS] 0]
read_lef -library {*}[lrange [setting GW_LEFS] 1 end]
source [setting GW_RC_TCL]
set_tie_cells -high [setting GW_TIEHI] -low [setting GW_TIELO] -per_port

# Keep every register in the polarity of the RTL so that the equivalence
# check pairs them, and gate each synchronous reset where a simulation from
# unknown values would otherwise keep an x.
set_design_rules -same_polarity -no_loops -keep_tap_names
set_reset_inputs i_rst_n
set_reset_gates -where_needed

# Expand a file list: sources, -f lists, +incdir+ and +define+
proc read_filelist { list } {
  set files {}
  set options {}
  set channel [open $list r]
  set words [regsub -all -line {(#|//).*$} [read $channel] ""]
  close $channel
  while { [llength $words] } {
    set words [lassign $words word]
    if { $word eq "-f" } {
      set words [lassign $words inner]
      lassign [read_filelist $inner] inner_files inner_options
      lappend files {*}$inner_files
      lappend options {*}$inner_options
    } elseif { [regexp {^\+incdir\+(.+)$} $word -> dirs] } {
      foreach dir [split [string trimright $dirs +] +] { lappend options -include $dir }
    } elseif { [regexp {^\+define\+(.+)$} $word -> defines] } {
      foreach define [split [string trimright $defines +] +] { lappend options -define $define }
    } elseif { [string match -* $word] || [string match +* $word] } {
      error "synth.tcl: $list: option $word is not understood"
    } else {
      lappend files $word
    }
  }
  return [list $files $options]
}

# Read the design
lassign [read_filelist [setting GW_FILELIST]] files options
set rtl_args [list -top $top -ignore_assertions {*}$options]
foreach word [setting GW_PARAMS none] {
  if { $word ne "none" } { lappend rtl_args -parameter $word }
}
puts "synth: reading [llength $files] files"
read_rtl {*}$rtl_args $files
link_design
read_sdc [setting GW_SDC]

# Time the reset. The constraints leave i_rst_n untimed until the placer
# buffers the net, and the layout estimate of synthesis buffers it in the same
# way, so synthesis builds for its paths and counts them in the estimate.
unset_path_exceptions -from [get_ports i_rst_n]

# Build for the clock of the constraints. A unit built alone needs only its
# timing, so it writes no stages and no netlist.
set alone [expr {[setting GW_ALONE 0] eq "1"}]
if { $alone } {
  synthesize -effort [setting GW_EFFORT medium]
} else {
  file mkdir $out/stages
  synthesize -effort [setting GW_EFFORT medium] -stages $out/stages
}

# Write the results
if { !$alone } {
  write_netlist $out/netlist.v
  report_cell_usage -flat > $out/cells.rpt
}
report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 20 -format full > $out/timing.rpt
report_worst_slack -max > $out/slack.rpt

# Report the paths from the reset on their own
report_checks -from [get_ports i_rst_n] -path_count 20 -format full > $out/reset.rpt

# Time the paths that end in each unit, and those that start in it. Only
# registers and macros keep the names of their unit in the flat netlist.
set units [setting GW_UNITS none]
if { $units ne "none" } {
  file mkdir $out/units
  foreach { name pattern } $units {
    set cells [get_cells -quiet $pattern]
    puts "synth: unit $name has [llength $cells] named cells"
    if { [llength $cells] == 0 } { continue }
    report_checks -to $cells -path_count 1 -format full > $out/units/$name.to.rpt
    report_checks -from $cells -path_count 1 -format full > $out/units/$name.from.rpt
  }
}
puts "synth: wrote the reports into $out"

# Post-synthesis timing at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

# The synchronous reset is one unbuffered net to every flop until placement buffers it,
# so its paths are left to the layout run and timed there.
set_false_path -from [get_ports i_rst_n]

puts "worst setup path"
report_checks -path_delay max -corner WC -format full -digits 1
puts "wns [format %.1f [sta::worst_slack -max -corner WC]]"
report_tns -digits 1

# Group port bits by bus name
proc port_buses { ports } {
  set buses [dict create]
  foreach port $ports {
    set name [get_full_name $port]
    set bus [regsub {\[[0-9]+\]$} $name ""]
    dict lappend buses $bus $port
  }
  return $buses
}

# Worst slack of a list of paths, which holds one path per path group
proc worst_slack_of { paths } {
  set worst [get_property [lindex $paths 0] slack]
  foreach path $paths {
    set worst [expr { min($worst, [get_property $path slack]) }]
  }
  return $worst
}

# Report the time each bus needs or takes at the boundary, for the budgets of
# bpsw.sdc. The port delays are set to zero first. An input's need runs from
# the edge to the capturing flop's setup, with the uncertainty, and an output's
# arrival runs from the edge to the port.
set period [get_property [get_clocks core_clock] period]
set uncertainty 20
set_input_delay 0 -clock io_clock [all_inputs -no_clocks]
set_output_delay 0 -clock io_clock [all_outputs]
dict for {bus bits} [port_buses [all_inputs -no_clocks]] {
  if { $bus == "i_rst_n" } {
    continue
  }
  set paths [find_timing_paths -from $bits -path_delay max -corner WC -group_path_count 1]
  if { [llength $paths] == 0 } {
    puts "boundary: input $bus unconstrained"
    continue
  }
  set slack [worst_slack_of $paths]
  puts [format "boundary: input %s need %.1f ps" $bus [expr { $period - $slack }]]
}
dict for {bus bits} [port_buses [all_outputs]] {
  set paths [find_timing_paths -to $bits -path_delay max -corner WC -group_path_count 1]
  if { [llength $paths] == 0 } {
    puts "boundary: output $bus unconstrained"
    continue
  }
  set slack [worst_slack_of $paths]
  puts [format "boundary: output %s arrival %.1f ps" $bus [expr { $period - $uncertainty - $slack }]]
}
puts "boundary: done"

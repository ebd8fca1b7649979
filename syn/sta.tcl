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

# Report the time each bus needs or takes at the boundary, for the budgets of
# bpsw.sdc. The port delays are set to zero first. An input's need runs from
# the edge to the capturing flop's setup, with the uncertainty, and an output's
# arrival runs from the edge to the port.
# Worst setup slack through any bit of a bus, or empty when no path is timed.
# A pin's slack is read once per bit, which is far quicker than a path search
# from every bit of a wide bus.
proc bus_slack { bits } {
  set worst ""
  foreach bit $bits {
    set slack [get_property $bit slack_max]
    if { $slack == "INF" || $slack == "" || abs($slack) > 1e20 } {
      continue
    }
    if { $worst == "" || $slack < $worst } {
      set worst $slack
    }
  }
  return $worst
}

set period [get_property [get_clocks core_clock] period]
set uncertainty 20
set_input_delay 0 -clock io_clock [all_inputs -no_clocks]
set_output_delay 0 -clock io_clock [all_outputs]
dict for {bus bits} [port_buses [all_inputs -no_clocks]] {
  if { $bus == "i_rst_n" } {
    continue
  }
  set slack [bus_slack $bits]
  if { $slack == "" } {
    puts "boundary: input $bus unconstrained"
    continue
  }
  puts [format "boundary: input %s need %.1f ps" $bus [expr { $period - $slack }]]
}
dict for {bus bits} [port_buses [all_outputs]] {
  set slack [bus_slack $bits]
  if { $slack == "" } {
    puts "boundary: output $bus unconstrained"
    continue
  }
  puts [format "boundary: output %s arrival %.1f ps" $bus [expr { $period - $uncertainty - $slack }]]
}
puts "boundary: done"

# Layout sign-off checks for one unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
set failures 0

# Read extracted parasitics
set spef $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef] } {
  read_spef $spef
} else {
  puts "signoff: no extracted parasitics at $spef"
  incr failures
}

# Count signal nets left without wires
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts "signoff: routed nets [expr { $signal_nets - $unrouted }] of $signal_nets"
if { $unrouted > 0 || $signal_nets == 0 } {
  incr failures
}

# Count router DRC violations from the router's report, or from the final
# count in its log where the router left no report
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set route_log $::env(LOG_DIR)/5_2_route.log
set violations ""
if { [file exists $drc_file] } {
  set handle [open $drc_file r]
  set violations [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
} elseif { [file exists $route_log] } {
  set handle [open $route_log r]
  foreach {line count} [regexp -all -inline -nocase {number of violations = (\d+)} [read $handle]] {
    set violations $count
  }
  close $handle
}
if { $violations == "" } {
  puts "signoff: no router DRC count in $drc_file or $route_log"
  incr failures
} else {
  puts "signoff: router DRC violations $violations"
  if { $violations > 0 } {
    incr failures
  }
}

# Check setup and hold at every corner
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set slack [sta::worst_slack -$check -corner $corner]
    set kind [expr { $check == "max" ? "setup" : "hold" }]

    # A corner without a timed path has no worst slack to report
    if { $slack > 1e20 } {
      puts "signoff: $corner $kind has no timed path"
      incr failures
      continue
    }
    puts [format "signoff: %s %s worst slack %.1f ps" $corner $kind $slack]
    if { $slack < 0 } {
      incr failures
      report_checks -path_delay $check -corner $corner -format full -digits 1
    }
  }
}

if { $failures == 0 } {
  puts "signoff: pass"
} else {
  puts "signoff: FAIL ($failures checks)"
}

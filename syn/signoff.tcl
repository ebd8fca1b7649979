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
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts "signoff: unrouted nets $unrouted"
if { $unrouted > 0 } {
  incr failures
}

# Count router DRC violations
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_file] } {
  puts "signoff: no router DRC report at $drc_file"
  incr failures
} else {
  set handle [open $drc_file r]
  set violations [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
  puts "signoff: router DRC violations $violations"
  if { $violations > 0 } {
    incr failures
  }
}

# Check setup and hold at every corner
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set slack [sta::worst_slack -$check -corner $corner]
    puts [format "signoff: %s %s worst slack %.1f ps" $corner \
      [expr { $check == "max" ? "setup" : "hold" }] $slack]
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

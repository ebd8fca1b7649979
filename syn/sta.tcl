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

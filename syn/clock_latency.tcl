# Clock tree latency of a unit

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] clock_tree.tcl]
load_design 4_cts.odb 4_cts.sdc
set_propagated_clock [get_clocks clk]
estimate_parasitics -placement

# Report the tree at both corners
foreach corner {WC BC} {
  puts "pnr check: clock tree at $corner"
  report_clock_latency -clocks [get_clocks clk] -scenes $corner -digits 1
}

# Print the earliest and latest register
foreach corner {WC BC} {
  lassign [shn_clock_latency $corner] minimum maximum
  puts [format "pnr latency: %s min %.1f ps, max %.1f ps" $corner $minimum $maximum]
}

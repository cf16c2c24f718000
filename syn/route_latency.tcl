# Clock tree latency after global routing

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] clock_tree.tcl]
load_design 5_1_grt.odb 5_1_grt.sdc
set_propagated_clock [get_clocks clk]

# Estimate the wires from the global route
read_guides $::env(RESULTS_DIR)/route.guide
estimate_parasitics -global_routing

# Report the tree at both corners
foreach corner {WC BC} {
  puts "pnr check: clock tree at $corner"
  report_clock_latency -clocks [get_clocks clk] -scenes $corner -digits 1
}

# Print the earliest and latest register
foreach corner {WC BC} {
  lassign [shn_clock_latency $corner] minimum maximum
  puts [format "pnr route latency: %s min %.1f ps, max %.1f ps" $corner $minimum $maximum]
}

# Sign-off checks of the routed design

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] clock_tree.tcl]
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Report the worst paths
foreach corner {WC BC} {
  puts "pnr check: worst setup path at $corner"
  report_checks -path_delay max -scenes $corner -digits 1
  puts "pnr check: worst hold path at $corner"
  report_checks -path_delay min -scenes $corner -digits 1
}

# Count unrouted nets
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Count router violations
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  puts "pnr check: missing $drc_file"
  exit 1
}
set handle [open $drc_file r]
set violations [regexp -all -line {^\s*violation type:} [read $handle]]
close $handle

# Check the port clock against the routed tree
# The port clock may be no later than the earliest register of the tree at either corner.
set port_latency [shn_port_latency $::env(RESULTS_DIR)/6_final.sdc]
foreach corner {WC BC} {
  lassign [shn_clock_latency $corner] minimum maximum
  puts [format "pnr check: clock latency at %s min %.1f ps, max %.1f ps, port clock %.1f ps" \
    $corner $minimum $maximum $port_latency]
  if {$port_latency > $minimum} {
    puts "pnr check: port clock latency exceeds the clock tree at $corner"
    exit 1
  }
}

# Print the summary
puts [format "pnr result: cells %d" [llength [[ord::get_db_block] getInsts]]]
puts [format "pnr result: unrouted nets %d" $unrouted]
puts [format "pnr result: router violations %d" $violations]
foreach corner {WC BC} {
  foreach {check side} {setup max hold min} {
    set slack [sta::worst_slack -scene $corner -$side]
    if {![string is double -strict $slack] || abs($slack) > 1e6} {
      puts "pnr check: no constrained $check path at $corner"
      exit 1
    }
    puts [format "pnr result: %s %s %.1f ps" $check $corner $slack]
  }
}

# Sign-off checks of the routed design

source $::env(SCRIPTS_DIR)/load.tcl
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

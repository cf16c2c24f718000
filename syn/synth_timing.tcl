# Timing of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Report the worst paths
puts "synth timing: worst setup path at WC"
report_checks -path_delay max -scenes WC -fields {slew cap fanout} -digits 1
puts "synth timing: worst hold path at BC"
report_checks -path_delay min -scenes BC -fields {slew cap fanout} -digits 1

# List the worst endpoints
puts "synth timing: worst setup endpoints at WC"
report_checks -path_delay max -scenes WC -group_path_count 40 -endpoint_path_count 1 -format end
puts "synth timing: worst hold endpoints at BC"
report_checks -path_delay min -scenes BC -group_path_count 20 -endpoint_path_count 1 -format end

# Sum cells and area
# Area is the placement footprint of every instance, macros included.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cell_count 0
set cell_area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($micron * $micron)}]
}

# Refuse a netlist with no timed path
set setup_wc [sta::worst_slack -scene WC -max]
set hold_bc [sta::worst_slack -scene BC -min]
foreach slack [list $setup_wc $hold_bc] {
  if {![string is double -strict $slack] || abs($slack) > 1e6} {
    puts "synth timing: no constrained path, slack $slack"
    exit 1
  }
}

# Print the summary
puts [format "synth result: cells %d" $cell_count]
puts [format "synth result: area %.1f um2" $cell_area]
puts [format "synth result: setup WC %.1f ps" $setup_wc]
puts [format "synth result: hold BC %.1f ps" $hold_bc]

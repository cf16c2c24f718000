# Flow synthesis with a lighter mapping script

# Swap the mapping script
# ABC's choice computation (dch) ran for hours on the data buffer's logic of about 300,000 AND
# nodes, where mapping alone takes minutes, so the flow's abc call runs abc_map.script instead.
# The call keeps its liberty files, dont-use list and constraints. The procedure survives the
# flow's import of the Yosys commands, because that import skips names that already exist.
set shn_abc_script [file join [file dirname [file normalize [info script]]] abc_map.script]

proc abc {args} {
  set index [lsearch -exact $args -script]
  if {$index >= 0} {
    lset args [expr {$index + 1}] $::shn_abc_script
  }
  yosys abc {*}$args
}

source $::env(SCRIPTS_DIR)/synth.tcl

# Salween-HN timing constraints

set clock_period 2778

# Port budgets
# Logic outside the block takes at most 30% and at least 5% of the period on each port path. The
# minimum gives every input path a hold check at the fast corner.
set port_max_delay [expr {0.30 * $clock_period}]
set port_min_delay [expr {0.05 * $clock_period}]

# Read the clock tree insertion delay
# SHN_CLOCK_LATENCY is the delay in ps from the clock port to the earliest register of the design's
# own clock tree, 0 when unset.
set clock_latency 0
if {[info exists ::env(SHN_CLOCK_LATENCY)] && $::env(SHN_CLOCK_LATENCY) ne ""} {
  set clock_latency $::env(SHN_CLOCK_LATENCY)
}

# Create the clock
create_clock -name clk -period $clock_period [get_ports clk]

# Give the ideal clock the tree delay
# The ideal latency holds only until the clock tree is built and the clock is propagated. It keeps
# the port paths before the tree as they were with no latency.
set_clock_latency $clock_latency [get_clocks clk]

# Create the port clock
# Port delays count from a virtual clock on the same tree, so the logic outside launches and
# captures through the same insertion delay as the registers inside.
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $clock_latency [get_clocks clk_ports]

# Constrain the data inputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $port_max_delay -clock clk_ports $data_inputs
set_input_delay -min $port_min_delay -clock clk_ports $data_inputs

# Constrain the outputs
set_output_delay -max $port_max_delay -clock clk_ports [all_outputs]
set_output_delay -min $port_min_delay -clock clk_ports [all_outputs]

# Salween-HN timing constraints

set clock_period 2778

# Port budgets
# Logic outside the block takes at most 30% and at least 5% of the period on each port path. The
# minimum gives every input path a hold check at the fast corner.
set port_max_delay [expr {0.30 * $clock_period}]
set port_min_delay [expr {0.05 * $clock_period}]

# Create the clock
create_clock -name clk -period $clock_period [get_ports clk]

# Constrain the data inputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $port_max_delay -clock clk $data_inputs
set_input_delay -min $port_min_delay -clock clk $data_inputs

# Constrain the outputs
set_output_delay -max $port_max_delay -clock clk [all_outputs]
set_output_delay -min $port_min_delay -clock clk [all_outputs]

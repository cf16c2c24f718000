`verilator_config

// Count no testbench lines, because the figure is for the RTL
coverage_off -file "dv/*"

// Count no checker lines, because they are simulation-only assertions (their cover points stay)
coverage_off -file "rtl/*_checker.sv"

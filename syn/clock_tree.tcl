# Clock tree latency

# Read the latency range of clk at one corner
# The rising edge is taken, because every register and macro of the design captures on it.
proc shn_clock_latency {corner} {
  sta::redirect_string_begin
  report_clock_latency -clocks [get_clocks clk] -scenes $corner -digits 1
  set text [sta::redirect_string_end]
  if {![regexp {rise -> rise.*?\n\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency\n} $text -> minimum maximum]} {
    puts "pnr check: no clock latency of clk at $corner"
    puts $text
    exit 1
  }
  return [list $minimum $maximum]
}

# Read the port clock latency of a written constraint file
proc shn_port_latency {sdc_file} {
  set handle [open $sdc_file r]
  set text [read $handle]
  close $handle
  if {![regexp {set_clock_latency -source (-?[0-9.]+) \[get_clocks \{clk_ports\}\]} $text -> latency]} {
    puts "pnr check: no source latency of clk_ports in $sdc_file"
    exit 1
  }
  return $latency
}

# Elaboration check of the whole design

set files {}
set fh [open rtl/shn_top.f r]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  lappend files $line
}
close $fh

# Read and elaborate
yosys read_slang -D SYNTHESIS --top shn_top {*}$files
yosys hierarchy -check -top shn_top
yosys proc
yosys flatten
yosys opt_clean

# Refuse latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_*

# Refuse loops, multiply driven nets and the undriven nets Yosys can see
yosys check -assert
puts "elab: no latch, loop, undriven or multiply driven net in shn_top"

[tasks]
n4
n5

[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
n4: read_slang -G N=4 -G AGE_W=3 -f files.f --top shn_wrr_arb_formal
n5: read_slang -G N=5 -G AGE_W=3 -f files.f --top shn_wrr_arb_formal
prep -top shn_wrr_arb_formal

[file files.f]
shn_first_set.sv
shn_rr_arb.sv
shn_rr_arb_checker.sv
shn_wrr_arb.sv
shn_wrr_arb_checker.sv
shn_wrr_arb_formal.sv

[files]
../rtl/common/shn_first_set.sv
../rtl/common/shn_rr_arb.sv
../rtl/common/shn_rr_arb_checker.sv
../rtl/rx/shn_wrr_arb.sv
../rtl/rx/shn_wrr_arb_checker.sv
shn_wrr_arb_formal.sv

[tasks]
n4
n5

[options]
mode prove
depth 8
timeout 60

[engines]
smtbmc yices

[script]
n4: read_slang -G N=4 shn_first_set.sv shn_rr_arb.sv shn_rr_arb_checker.sv shn_rr_arb_formal.sv --top shn_rr_arb_formal
n5: read_slang -G N=5 shn_first_set.sv shn_rr_arb.sv shn_rr_arb_checker.sv shn_rr_arb_formal.sv --top shn_rr_arb_formal
prep -top shn_rr_arb_formal

[files]
../rtl/common/shn_first_set.sv
../rtl/common/shn_rr_arb.sv
../rtl/common/shn_rr_arb_checker.sv
shn_rr_arb_formal.sv

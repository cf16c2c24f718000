[tasks]
table

[options]
mode prove
depth 3
timeout 120

[engines]
smtbmc bitwuzla

[script]
read_slang -f files.f --top shn_sf_decide_formal
prep -top shn_sf_decide_formal

[file files.f]
shn_pkg.sv
shn_sf_decide.sv
shn_sf_decide_checker.sv
shn_sf_decide_formal.sv

[files]
../rtl/shn_pkg.sv
../rtl/sf/shn_sf_decide.sv
../rtl/sf/shn_sf_decide_checker.sv
shn_sf_decide_formal.sv

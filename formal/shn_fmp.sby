[tasks]
vectors4

[options]
mode prove
depth 10
timeout 120

[engines]
smtbmc bitwuzla

[script]
read_slang -G VECTORS=4 -f files.f --top shn_fmp_formal
prep -top shn_fmp_formal

[file files.f]
shn_pkg.sv
shn_sf_pkg.sv
shn_fmp_if.sv
shn_ram_1r1w.sv
shn_secded_enc.sv
shn_secded_dec.sv
shn_fmp.sv
shn_fmp_free_checker.sv
shn_fmp_formal.sv

[files]
../rtl/shn_pkg.sv
../rtl/sf/shn_sf_pkg.sv
../rtl/if/shn_fmp_if.sv
../rtl/common/shn_ram_1r1w.sv
../rtl/common/shn_secded_enc.sv
../rtl/common/shn_secded_dec.sv
../rtl/fmp/shn_fmp.sv
../rtl/fmp/shn_fmp_free_checker.sv
shn_fmp_formal.sv

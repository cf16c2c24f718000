# Equivalence of mutant m18 with the register block, run from the repository root after
# make mutants has written the mutated copy to build/mutants/m18

[gold]
read_slang rtl/shn_pkg.sv rtl/csr/shn_csr.sv --top shn_csr
prep -top shn_csr
memory_map
opt_clean

[gate]
read_slang rtl/shn_pkg.sv build/mutants/m18/rtl/csr/shn_csr.sv --top shn_csr
prep -top shn_csr
memory_map
opt_clean

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla

`verilator_config
// The test forces the error counts to reach saturation, which Verilator sees as a second
// driver of count_q.
lint_off -rule MULTIDRIVEN -file "*/rtl/csr/shn_csr.sv" -match "*'count_q'*"
lint_off -rule MULTIDRIVEN -file "*/rtl/csr/shn_csr.sv" -match "*'stash_count_q'*"

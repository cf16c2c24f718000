`verilator_config

// No tracker action depends on whether snooped data was dirty, and the victim buffer keeps its own flag
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/shn_snpdone_if.sv" -match "*'dirty'*"

// The tracker's data buffer reads are scheduled by count, so the read-valid flag is unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/shn_dbr_if.sv" -match "*'rsp_valid'*"

// Signals kept for the bound checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/sf/shn_sf.sv" -match "*'hp4_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sf/shn_sf.sv" -match "*'hp4_resv_seen'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sf/shn_sf.sv" -match "*'bank_conflict'*"

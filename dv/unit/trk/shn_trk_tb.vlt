`verilator_config
// Keep one copy of the tracker entry model so the build stays short
no_inline -module "shn_trk_entry"

[tasks]
agents3

[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -G AGENTS=3 -f files.f --top shn_rty_formal
prep -top shn_rty_formal

[file files.f]
shn_pkg.sv
shn_rty_if.sv
shn_fifo.sv
shn_fifo_order_checker.sv
shn_first_set.sv
shn_onehot_enc.sv
shn_rr_arb.sv
shn_rr_arb_checker.sv
shn_rty.sv
shn_rty_checker.sv
shn_rty_queue_checker.sv
shn_rty_formal.sv

[files]
../rtl/shn_pkg.sv
../rtl/if/shn_rty_if.sv
../rtl/common/shn_fifo.sv
../rtl/common/shn_fifo_order_checker.sv
../rtl/common/shn_first_set.sv
../rtl/common/shn_onehot_enc.sv
../rtl/common/shn_rr_arb.sv
../rtl/common/shn_rr_arb_checker.sv
../rtl/rty/shn_rty.sv
../rtl/rty/shn_rty_checker.sv
../rtl/rty/shn_rty_queue_checker.sv
shn_rty_formal.sv

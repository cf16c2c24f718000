[tasks]
depth1
depth3
depth4

[options]
mode prove
depth 6
timeout 60

[engines]
smtbmc yices

[script]
depth1: read_slang -G DEPTH=1 shn_fifo.sv shn_fifo_order_checker.sv shn_fifo_formal.sv --top shn_fifo_formal
depth3: read_slang -G DEPTH=3 shn_fifo.sv shn_fifo_order_checker.sv shn_fifo_formal.sv --top shn_fifo_formal
depth4: read_slang -G DEPTH=4 shn_fifo.sv shn_fifo_order_checker.sv shn_fifo_formal.sv --top shn_fifo_formal
prep -top shn_fifo_formal

[files]
../rtl/common/shn_fifo.sv
../rtl/common/shn_fifo_order_checker.sv
shn_fifo_formal.sv

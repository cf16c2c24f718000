[tasks]
depth1 depth1_param
depth3 depth3_param
depth4 depth4_param

[options]
mode prove
depth 6
timeout 60

[engines]
smtbmc yices

[script]
depth1_param: read_slang -G DEPTH=1 shn_fifo.sv shn_fifo_order_checker.sv shn_fifo_formal.sv --top shn_fifo_formal
depth3_param: read_slang -G DEPTH=3 shn_fifo.sv shn_fifo_order_checker.sv shn_fifo_formal.sv --top shn_fifo_formal
depth4_param: read_slang -G DEPTH=4 shn_fifo.sv shn_fifo_order_checker.sv shn_fifo_formal.sv --top shn_fifo_formal
prep -top shn_fifo_formal

[files]
../rtl/common/shn_fifo.sv
../rtl/common/shn_fifo_order_checker.sv
shn_fifo_formal.sv

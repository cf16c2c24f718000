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
depth1: read_slang -G DEPTH=1 shn_req_buf.sv shn_req_buf_checker.sv shn_req_buf_formal.sv --top shn_req_buf_formal
depth3: read_slang -G DEPTH=3 shn_req_buf.sv shn_req_buf_checker.sv shn_req_buf_formal.sv --top shn_req_buf_formal
depth4: read_slang -G DEPTH=4 shn_req_buf.sv shn_req_buf_checker.sv shn_req_buf_formal.sv --top shn_req_buf_formal
prep -top shn_req_buf_formal

[files]
../rtl/rx/shn_req_buf.sv
../rtl/rx/shn_req_buf_checker.sv
shn_req_buf_formal.sv

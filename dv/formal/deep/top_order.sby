[options]
mode bmc
depth 63
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -f rtl/flo_top.f --top fv_top_order fv_top_order.sv
prep -top fv_top_order
setundef -anyseq

[files]
dv/formal/fv_top_order.sv
rtl rtl

[options]
mode prove
depth 6
timeout 900

[engines]
smtbmc yices

[script]
read_slang -I. -DBULK_ROUND --top fv_egress fv_egress.sv flo_egress.v flo_rr_pick.v
prep -top fv_egress
setundef -anyseq

[files]
dv/formal/fv_egress.sv
rtl/include/flo_defs.vh
rtl/egress/flo_egress.v
rtl/common/flo_rr_pick.v

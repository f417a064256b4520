[options]
mode prove
depth 4
timeout 120

[engines]
smtbmc yices

[script]
read_slang --top fv_om_tag fv_om_tag.sv flo_om_tag.v
prep -top fv_om_tag
setundef -anyseq

[files]
dv/formal/fv_om_tag.sv
rtl/om/flo_om_tag.v

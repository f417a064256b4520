[tasks]
cm_im
om_cm

[options]
mode prove
timeout 120

[engines]
smtbmc yices

[script]
cm_im: read_slang --top fv_credit -G PAYLOAD_W=12 fv_credit.sv flo_credit.v
om_cm: read_slang --top fv_credit -G PAYLOAD_W=3 fv_credit.sv flo_credit.v
prep -top fv_credit
setundef -anyseq

[files]
dv/formal/fv_credit.sv
rtl/credit/flo_credit.v

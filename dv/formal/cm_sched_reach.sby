[options]
mode cover
depth 24
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I. --top fv_cm_sched fv_cm_sched.sv flo_cm_sched.v flo_rr_pick.v
prep -top fv_cm_sched
setundef -anyseq

[files]
dv/formal/fv_cm_sched.sv
rtl/include/flo_defs.vh
rtl/cm/flo_cm_sched.v
rtl/common/flo_rr_pick.v

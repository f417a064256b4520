[options]
mode prove
depth 1
timeout 120

[engines]
smtbmc bitwuzla

[script]
read_slang -I. --top fv_fence -G COUNTS=0 fv_fence.sv flo_fence.v flo_im_credit.v
prep -top fv_fence
setundef -anyseq

[files]
dv/formal/fv_fence.sv
rtl/include/flo_defs.vh
rtl/fence/flo_fence.v
rtl/im_disp/flo_im_credit.v

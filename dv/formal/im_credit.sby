[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -I. --top fv_im_credit fv_im_credit.sv flo_im_credit.v
prep -top fv_im_credit
setundef -anyseq

[files]
dv/formal/fv_im_credit.sv
rtl/include/flo_defs.vh
rtl/im_disp/flo_im_credit.v

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -I. --top fv_im_queue fv_im_queue.sv flo_im_queue.v flo_fifo.v
prep -top fv_im_queue
setundef -anyseq

[files]
dv/formal/fv_im_queue.sv
rtl/include/flo_defs.vh
rtl/im_disp/flo_im_queue.v
rtl/common/flo_fifo.v

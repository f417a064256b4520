[options]
mode bmc
depth 32
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -I. -DPROGRESS --top fv_im_disp -G URGENT=1 -G PINNED_ONLY=1 fv_im_disp.sv flo_im_disp.v flo_im_queue.v flo_im_credit.v flo_im_cand.v flo_im_match.v flo_im_wave.v flo_fifo.v flo_rr_pick.v
prep -top fv_im_disp
setundef -anyseq

[files]
dv/formal/fv_im_disp.sv
rtl/include/flo_defs.vh
rtl/im_disp/flo_im_disp.v
rtl/im_disp/flo_im_queue.v
rtl/im_disp/flo_im_credit.v
rtl/im_disp/flo_im_cand.v
rtl/im_disp/flo_im_match.v
rtl/im_disp/flo_im_wave.v
rtl/common/flo_fifo.v
rtl/common/flo_rr_pick.v

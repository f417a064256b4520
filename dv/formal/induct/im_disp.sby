[tasks]
g0
g1
g2
g3
g4
g5

[options]
mode prove
depth 1
timeout 900

[engines]
g0: smtbmc yices
g1: smtbmc bitwuzla
g2: smtbmc bitwuzla
g3: smtbmc yices
g4: smtbmc yices
g5: smtbmc yices

[script]
g0: read_slang -I. -DINDUCTION --top fv_im_disp -G INV_GROUP=0 fv_im_disp.sv flo_im_disp.v flo_im_queue.v flo_im_credit.v flo_im_cand.v flo_im_match.v flo_im_wave.v flo_fifo.v flo_rr_pick.v
g1: read_slang -I. -DINDUCTION --top fv_im_disp -G INV_GROUP=1 fv_im_disp.sv flo_im_disp.v flo_im_queue.v flo_im_credit.v flo_im_cand.v flo_im_match.v flo_im_wave.v flo_fifo.v flo_rr_pick.v
g2: read_slang -I. -DINDUCTION --top fv_im_disp -G INV_GROUP=2 fv_im_disp.sv flo_im_disp.v flo_im_queue.v flo_im_credit.v flo_im_cand.v flo_im_match.v flo_im_wave.v flo_fifo.v flo_rr_pick.v
g3: read_slang -I. -DINDUCTION --top fv_im_disp -G INV_GROUP=3 fv_im_disp.sv flo_im_disp.v flo_im_queue.v flo_im_credit.v flo_im_cand.v flo_im_match.v flo_im_wave.v flo_fifo.v flo_rr_pick.v
g4: read_slang -I. -DINDUCTION --top fv_im_disp -G INV_GROUP=4 fv_im_disp.sv flo_im_disp.v flo_im_queue.v flo_im_credit.v flo_im_cand.v flo_im_match.v flo_im_wave.v flo_fifo.v flo_rr_pick.v
g5: read_slang -I. -DINDUCTION --top fv_im_disp -G INV_GROUP=5 fv_im_disp.sv flo_im_disp.v flo_im_queue.v flo_im_credit.v flo_im_cand.v flo_im_match.v flo_im_wave.v flo_fifo.v flo_rr_pick.v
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

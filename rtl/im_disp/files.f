rtl/im_disp/flo_im_wave.v
rtl/im_disp/flo_im_credit.v
rtl/im_disp/flo_im_queue.v
rtl/im_disp/flo_im_cand.v
rtl/im_disp/flo_im_match.v
rtl/im_disp/flo_im_disp.v
rtl/im_disp/flo_im_drop.v

[gold]
read -sv -I@GOLD@/rtl/include @GOLD@/rtl/common/flo_fifo.v @GOLD@/rtl/common/flo_rr_pick.v @GOLD@/rtl/im_disp/flo_im_wave.v @GOLD@/rtl/im_disp/flo_im_credit.v @GOLD@/rtl/im_disp/flo_im_queue.v @GOLD@/rtl/im_disp/flo_im_cand.v @GOLD@/rtl/im_disp/flo_im_match.v @GOLD@/rtl/im_disp/flo_im_disp.v
chparam -set MOD_PORTS 2 -set CENTERS 2 -set MODULES 2 -set CLASSES 2 flo_im_disp
prep -top flo_im_disp
memory_map

[gate]
read -sv -I@GATE@/rtl/include @GATE@/rtl/common/flo_fifo.v @GATE@/rtl/common/flo_rr_pick.v @GATE@/rtl/im_disp/flo_im_wave.v @GATE@/rtl/im_disp/flo_im_credit.v @GATE@/rtl/im_disp/flo_im_queue.v @GATE@/rtl/im_disp/flo_im_cand.v @GATE@/rtl/im_disp/flo_im_match.v @GATE@/rtl/im_disp/flo_im_disp.v
chparam -set MOD_PORTS 2 -set CENTERS 2 -set MODULES 2 -set CLASSES 2 flo_im_disp
prep -top flo_im_disp
memory_map

[strategy sat]
use sat
depth 1

[collect *]
group *

+incdir+rtl/include
rtl/im_buf/flo_im_adm.v
rtl/im_buf/flo_im_store.v
rtl/im_buf/flo_im_check.v
rtl/im_buf/flo_im_buf.v

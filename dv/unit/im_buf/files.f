-f rtl/common/files.f
-f rtl/im_buf/files.f
dv/bind/flo_im_buf_chk.sv
dv/unit/im_buf/tb_flo_im_buf.sv

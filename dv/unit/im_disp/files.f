-f rtl/common/files.f
-f rtl/im_disp/files.f
dv/bind/flo_im_disp_chk.sv
dv/bind/flo_im_disp_inv.sv
+incdir+dv/unit/im_disp
dv/unit/im_disp/tb_flo_im_disp.sv
dv/unit/im_disp/tb_flo_im_disp_m8.sv
dv/unit/im_disp/tb_flo_im_disp_m16.sv
dv/unit/im_disp/tb_flo_im_disp_odd.sv

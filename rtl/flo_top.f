+incdir+rtl/include
-f rtl/common/files.f
-f rtl/ingress/files.f
-f rtl/im_buf/files.f
-f rtl/im_disp/files.f
-f rtl/cm/files.f
-f rtl/credit/files.f
-f rtl/om/files.f
-f rtl/egress/files.f
-f rtl/fence/files.f
-f rtl/regs/files.f
-f rtl/stats/files.f
rtl/top/flo_err_record.v
rtl/top/flo_top.v

+incdir+rtl/include
-f rtl/common/files.f
-f rtl/om/files.f
dv/bind/flo_om_chk.sv
dv/unit/om/tb_om.sv

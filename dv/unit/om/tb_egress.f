+incdir+rtl/include
-f rtl/common/files.f
-f rtl/egress/files.f
dv/bind/flo_egress_chk.sv
dv/bind/flo_egress_inv.sv
dv/unit/om/tb_egress.sv

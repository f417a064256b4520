-f rtl/common/files.f
-f rtl/ingress/files.f
dv/bind/flo_fifo_chk.sv
dv/bind/flo_rr_pick_chk.sv
dv/bind/flo_ingress_chk.sv
dv/unit/ingress/tb_flo_ingress.sv

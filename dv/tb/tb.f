-f rtl/flo_top.f
+incdir+rtl/include
+incdir+dv/tb
dv/tb/flo_tb_pkg.sv
dv/bind/flo_top_chk.sv
dv/tb/flo_tb.sv

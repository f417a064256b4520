+incdir+rtl/include
-f rtl/fence/files.f
dv/bind/flo_fence_chk.sv
dv/unit/fence/tb_flo_fence.sv

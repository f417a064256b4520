+incdir+rtl/include
-f rtl/regs/files.f
dv/bind/flo_regs_chk.sv
dv/unit/regs/tb_flo_regs.sv
dv/unit/regs/tb_flo_regs_small.sv

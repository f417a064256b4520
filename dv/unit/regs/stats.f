+incdir+rtl/include
-f rtl/stats/files.f
dv/bind/flo_stats_chk.sv
dv/unit/regs/tb_flo_stats.sv
dv/unit/regs/tb_flo_stats_small.sv

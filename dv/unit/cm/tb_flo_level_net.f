-f rtl/credit/files.f
dv/bind/flo_level_net_chk.sv
dv/unit/cm/tb_flo_level_net.sv

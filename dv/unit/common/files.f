-f rtl/common/files.f
dv/bind/flo_fifo_chk.sv
dv/bind/flo_rr_pick_chk.sv
dv/unit/common/tb_flo_secded.sv
dv/unit/common/tb_flo_rr_pick.sv
dv/unit/common/tb_flo_fifo.sv
dv/unit/common/tb_flo_ram.sv

-f rtl/common/files.f
-f rtl/cm/files.f
dv/bind/flo_cm_chk.sv
dv/bind/flo_cm_bank_chk.sv
dv/bind/flo_cm_sched_chk.sv
dv/bind/flo_cm_drop_chk.sv
dv/bind/flo_cm_level_chk.sv
dv/unit/cm/tb_flo_cm.sv

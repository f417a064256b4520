-f rtl/common/files.f
-f rtl/cm/files.f
dv/bind/flo_cm_level_chk.sv
dv/unit/cm/tb_flo_cm_level.sv

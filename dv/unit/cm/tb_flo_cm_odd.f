-f dv/unit/cm/tb_flo_cm.f
dv/unit/cm/tb_flo_cm_odd.sv

-f rtl/credit/files.f
dv/bind/flo_credit_chk.sv
dv/unit/cm/tb_flo_credit_reset.sv

-f dv/unit/om/tb_om.f
dv/unit/om/tb_om_small.sv

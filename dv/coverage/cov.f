-f dv/tb/tb.f
dv/coverage/flo_top_cov.sv

+incdir+rtl/include
rtl/egress/flo_egress.v

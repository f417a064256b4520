rtl/ingress/flo_ingress_group.v
rtl/ingress/flo_ingress_port.v
rtl/ingress/flo_ingress.v

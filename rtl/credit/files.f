+incdir+rtl/include
rtl/credit/flo_credit.v
rtl/credit/flo_level_net.v

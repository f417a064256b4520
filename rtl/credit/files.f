+incdir+rtl/include
rtl/credit/flo_credit.v

+incdir+rtl/include
rtl/regs/flo_regs.v

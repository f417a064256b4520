+incdir+rtl/include
rtl/fence/flo_fence.v

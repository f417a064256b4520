+incdir+rtl/include
rtl/cm/flo_cm_in.v
rtl/cm/flo_cm_bank.v
rtl/cm/flo_cm_sched.v
rtl/cm/flo_cm_out.v
rtl/cm/flo_cm_level.v
rtl/cm/flo_cm.v
rtl/cm/flo_cm_drop.v

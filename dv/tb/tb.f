-f rtl/flo_top.f
+incdir+rtl/include
+incdir+dv/tb
dv/tb/flo_tb_pkg.sv
dv/bind/flo_top_chk.sv
dv/tb/flo_ecc_inject.sv
dv/tb/flo_tb.sv
dv/bind/flo_om_tag_inv.sv
dv/bind/flo_credit_chk.sv
dv/bind/flo_level_net_chk.sv
dv/bind/flo_cm_level_chk.sv
dv/bind/flo_fence_chk.sv
dv/bind/flo_fence_inv.sv
dv/bind/flo_order_inv.sv
dv/bind/flo_cm_sched_inv.sv
dv/bind/flo_cm_sched_chk.sv
dv/bind/flo_im_disp_inv.sv
dv/bind/flo_im_disp_room.sv
dv/bind/flo_im_disp_wait.sv
dv/bind/flo_cm_bank_inv.sv
dv/bind/flo_im_store_inv.sv
dv/bind/flo_om_bank_inv.sv
dv/bind/flo_egress_inv.sv
dv/bind/flo_slot_mon.sv
dv/bind/flo_pause_mon.sv
dv/bind/flo_im_drop_chk.sv
dv/bind/flo_cm_drop_chk.sv

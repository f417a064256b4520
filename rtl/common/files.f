+incdir+rtl/include
rtl/common/flo_ram_sp.v
rtl/common/flo_ram_1r1w.v
rtl/common/flo_secded_matrix.v
rtl/common/flo_secded_enc.v
rtl/common/flo_secded_dec.v
rtl/common/flo_rr_pick.v
rtl/common/flo_fifo.v
rtl/common/fakeram7_64x256.v
rtl/common/fakeram7_256x256.v
rtl/common/fakeram7_2048x39.v
rtl/common/fakeregfile_64x64.v
rtl/common/flo_lane_enc.v
rtl/common/flo_lane_dec.v

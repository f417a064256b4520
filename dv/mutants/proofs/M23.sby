# mask	rtl/im_buf/flo_im_store.v	assign enq_queue = enq_queue_reg;	assign enq_queue = enq_queue_reg & {QUEUE_W{enq_vld_reg}};
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read -sv -I@GOLD@/rtl/include @GOLD@/rtl/common/flo_ram_sp.v @GOLD@/rtl/common/flo_ram_1r1w.v @GOLD@/rtl/common/flo_secded_matrix.v @GOLD@/rtl/common/flo_secded_enc.v @GOLD@/rtl/common/flo_secded_dec.v @GOLD@/rtl/common/flo_fifo.v @GOLD@/rtl/common/fakeram7_64x256.v @GOLD@/rtl/common/fakeram7_256x256.v @GOLD@/rtl/common/fakeram7_2048x39.v @GOLD@/rtl/common/fakeregfile_64x64.v @GOLD@/rtl/im_buf/flo_im_store.v
chparam -set MOD_PORTS 2 -set CENTERS 2 -set MODULES 2 -set CLASSES 2 flo_im_store
prep -top flo_im_store
expose -evert flo_im_store/c:cell_ram flo_im_store/c:free_ram flo_im_store/c:next_ram flo_im_store/c:pending
flatten
memory_map
opt_clean
rename flo_im_store gold
expose -dff gold/w:* gold/w:enq_queue_reg %d
setundef -zero -init
design -stash gold
read -sv -I@GATE@/rtl/include @GATE@/rtl/common/flo_ram_sp.v @GATE@/rtl/common/flo_ram_1r1w.v @GATE@/rtl/common/flo_secded_matrix.v @GATE@/rtl/common/flo_secded_enc.v @GATE@/rtl/common/flo_secded_dec.v @GATE@/rtl/common/flo_fifo.v @GATE@/rtl/common/fakeram7_64x256.v @GATE@/rtl/common/fakeram7_256x256.v @GATE@/rtl/common/fakeram7_2048x39.v @GATE@/rtl/common/fakeregfile_64x64.v @GATE@/rtl/im_buf/flo_im_store.v
chparam -set MOD_PORTS 2 -set CENTERS 2 -set MODULES 2 -set CLASSES 2 flo_im_store
prep -top flo_im_store
expose -evert flo_im_store/c:cell_ram flo_im_store/c:free_ram flo_im_store/c:next_ram flo_im_store/c:pending
flatten
memory_map
opt_clean
rename flo_im_store gate
expose -dff gate/w:* gate/w:enq_queue_reg %d
setundef -zero -init
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

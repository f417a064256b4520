[tasks]
g0
g1
g2
g3

[options]
mode prove
depth 1
timeout 1800

[engines]
smtbmc bitwuzla
smtbmc yices

[script]
g0: read_slang -I. -DINDUCTION --top fv_im_store -G INV_GROUP=0 fv_im_store.sv flo_im_store.v flo_fifo.v flo_ram_1r1w.v fakeregfile_64x64.v fv_ram_open.sv flo_secded_dec.v flo_secded_matrix.v
g1: read_slang -I. -DINDUCTION --top fv_im_store -G INV_GROUP=1 fv_im_store.sv flo_im_store.v flo_fifo.v flo_ram_1r1w.v fakeregfile_64x64.v fv_ram_open.sv flo_secded_dec.v flo_secded_matrix.v
g2: read_slang -I. -DINDUCTION --top fv_im_store -G INV_GROUP=2 fv_im_store.sv flo_im_store.v flo_fifo.v flo_ram_1r1w.v fakeregfile_64x64.v fv_ram_open.sv flo_secded_dec.v flo_secded_matrix.v
g3: read_slang -I. -DINDUCTION --top fv_im_store -G INV_GROUP=3 fv_im_store.sv flo_im_store.v flo_fifo.v flo_ram_1r1w.v fakeregfile_64x64.v fv_ram_open.sv flo_secded_dec.v flo_secded_matrix.v
prep -top fv_im_store
setundef -anyseq

[files]
dv/formal/fv_im_store.sv
dv/formal/fv_ram_open.sv
rtl/include/flo_defs.vh
rtl/im_buf/flo_im_store.v
rtl/common/flo_fifo.v
rtl/common/flo_ram_1r1w.v
rtl/common/fakeregfile_64x64.v
rtl/common/flo_secded_dec.v
rtl/common/flo_secded_matrix.v

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I. -DINDUCTION --top fv_im_store fv_im_store.sv flo_im_store.v flo_fifo.v flo_ram_1r1w.v fakeregfile_64x64.v fv_ram_open.sv flo_secded_dec.v flo_secded_matrix.v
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

[options]
mode bmc
depth 15
timeout 900

[engines]
abc bmc3

[script]
read_slang -I. --top fv_im_store fv_im_store.sv flo_im_store.v flo_fifo.v flo_ram_1r1w.v fakeregfile_64x64.v fv_ram_open.sv flo_secded_dec.v flo_secded_matrix.v
prep -top fv_im_store
memory_map
opt -fast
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

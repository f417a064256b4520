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
g0: read_slang -I. -DINDUCTION --top fv_cm_bank -G INV_GROUP=0 fv_cm_bank.sv flo_cm_bank.v flo_ram_sp.v flo_ram_1r1w.v flo_fifo.v fakeram7_64x256.v fakeram7_256x256.v fakeram7_2048x39.v fakeregfile_64x64.v
g1: read_slang -I. -DINDUCTION --top fv_cm_bank -G INV_GROUP=1 fv_cm_bank.sv flo_cm_bank.v flo_ram_sp.v flo_ram_1r1w.v flo_fifo.v fakeram7_64x256.v fakeram7_256x256.v fakeram7_2048x39.v fakeregfile_64x64.v
g2: read_slang -I. -DINDUCTION --top fv_cm_bank -G INV_GROUP=2 fv_cm_bank.sv flo_cm_bank.v flo_ram_sp.v flo_ram_1r1w.v flo_fifo.v fakeram7_64x256.v fakeram7_256x256.v fakeram7_2048x39.v fakeregfile_64x64.v
g3: read_slang -I. -DINDUCTION --top fv_cm_bank -G INV_GROUP=3 fv_cm_bank.sv flo_cm_bank.v flo_ram_sp.v flo_ram_1r1w.v flo_fifo.v fakeram7_64x256.v fakeram7_256x256.v fakeram7_2048x39.v fakeregfile_64x64.v
prep -top fv_cm_bank
setundef -anyseq

[files]
dv/formal/fv_cm_bank.sv
rtl/include/flo_defs.vh
rtl/cm/flo_cm_bank.v
rtl/common/flo_ram_sp.v
rtl/common/flo_ram_1r1w.v
rtl/common/flo_fifo.v
rtl/common/fakeram7_64x256.v
rtl/common/fakeram7_256x256.v
rtl/common/fakeram7_2048x39.v
rtl/common/fakeregfile_64x64.v

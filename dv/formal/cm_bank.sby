[options]
mode bmc
depth 12
timeout 900

[engines]
smtbmc yices

[script]
read_slang -I. --top fv_cm_bank fv_cm_bank.sv flo_cm_bank.v flo_ram_sp.v flo_ram_1r1w.v flo_fifo.v fakeram7_64x256.v fakeram7_256x256.v fakeram7_2048x39.v fakeregfile_64x64.v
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

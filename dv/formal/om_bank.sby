[options]
mode bmc
depth 16
timeout 900

[engines]
abc bmc3

[script]
read_slang -I. --top fv_om_bank fv_om_bank.sv flo_om.v flo_om_tag.v fv_ram_open.sv flo_secded_enc.v flo_secded_dec.v flo_secded_matrix.v
prep -top fv_om_bank
memory_map
opt -fast
setundef -anyseq

[files]
dv/formal/fv_om_bank.sv
dv/formal/fv_ram_open.sv
rtl/include/flo_defs.vh
rtl/om/flo_om.v
rtl/om/flo_om_tag.v
rtl/common/flo_secded_enc.v
rtl/common/flo_secded_dec.v
rtl/common/flo_secded_matrix.v

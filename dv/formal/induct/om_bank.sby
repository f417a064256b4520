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
g0: read_slang -I. -DINDUCTION --top fv_om_bank -G INV_GROUP=0 fv_om_bank.sv flo_om.v flo_om_tag.v fv_ram_open.sv flo_secded_enc.v flo_secded_dec.v flo_secded_matrix.v
g1: read_slang -I. -DINDUCTION --top fv_om_bank -G INV_GROUP=1 fv_om_bank.sv flo_om.v flo_om_tag.v fv_ram_open.sv flo_secded_enc.v flo_secded_dec.v flo_secded_matrix.v
g2: read_slang -I. -DINDUCTION --top fv_om_bank -G INV_GROUP=2 fv_om_bank.sv flo_om.v flo_om_tag.v fv_ram_open.sv flo_secded_enc.v flo_secded_dec.v flo_secded_matrix.v
g3: read_slang -I. -DINDUCTION --top fv_om_bank -G INV_GROUP=3 fv_om_bank.sv flo_om.v flo_om_tag.v fv_ram_open.sv flo_secded_enc.v flo_secded_dec.v flo_secded_matrix.v
prep -top fv_om_bank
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

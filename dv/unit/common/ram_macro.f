-f rtl/common/files.f
dv/unit/common/tb_flo_ram_case.sv
dv/unit/common/tb_flo_ram_macro.sv

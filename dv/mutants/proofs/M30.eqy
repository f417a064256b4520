[gold]
read -sv -I@GOLD@/rtl/include @GOLD@/rtl/regs/flo_regs.v
chparam -set MOD_PORTS 2 -set CENTERS 2 -set MODULES 2 -set CLASSES 2 -set GROUPS 4 flo_regs
prep -top flo_regs
memory_map

[gate]
read -sv -I@GATE@/rtl/include @GATE@/rtl/regs/flo_regs.v
chparam -set MOD_PORTS 2 -set CENTERS 2 -set MODULES 2 -set CLASSES 2 -set GROUPS 4 flo_regs
prep -top flo_regs
memory_map

[strategy sby]
use sby
engine smtbmc yices
depth 1

[collect *]
group *

# mask	rtl/regs/flo_regs.v	assign commit_map = commit_map_reg;	assign commit_map = commit_map_reg & {PORTS{commit_vld_reg}};
# mask	rtl/regs/flo_regs.v	assign commit_invalidate = commit_invalidate_reg;	assign commit_invalidate = commit_invalidate_reg && commit_vld_reg;
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read -sv -I@GOLD@/rtl/include @GOLD@/rtl/regs/flo_regs.v
chparam -set MOD_PORTS 2 -set CENTERS 2 -set MODULES 2 -set CLASSES 2 -set GROUPS 4 flo_regs
prep -top flo_regs
flatten
memory_map
opt_clean
rename flo_regs gold
expose -dff gold/w:* gold/w:commit_invalidate_reg %d
setundef -zero -init
design -stash gold
read -sv -I@GATE@/rtl/include @GATE@/rtl/regs/flo_regs.v
chparam -set MOD_PORTS 2 -set CENTERS 2 -set MODULES 2 -set CLASSES 2 -set GROUPS 4 flo_regs
prep -top flo_regs
flatten
memory_map
opt_clean
rename flo_regs gate
expose -dff gate/w:* gate/w:commit_invalidate_reg %d
setundef -zero -init
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

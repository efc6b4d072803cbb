[options]
mode cover
timeout 600
depth 24

[engines]
smtbmc yices

[script]
read_slang -I include --top chk_lane_top -G MAX_ROWS=256 mld_chk_lane.v mld_chk_walk.v mld_chk_tend.v mld_chk_add.v mld_chk_cmp.v mld_acc_fadd.v formal_reset.sv chk_lane_top.sv
prep -top chk_lane_top

[files]
../rtl/include/
../rtl/chk/mld_chk_lane.v
../rtl/chk/mld_chk_walk.v
../rtl/chk/mld_chk_tend.v
../rtl/chk/mld_chk_add.v
../rtl/chk/mld_chk_cmp.v
../rtl/acc/mld_acc_fadd.v
formal_reset.sv
chk_lane_top.sv

rtl/acc/mld_acc_fadd.v
rtl/chk/mld_chk_add.v
rtl/chk/mld_chk_cmp.v
rtl/chk/mld_chk_lane.v
rtl/chk/mld_chk_tend.v
rtl/chk/mld_chk_walk.v

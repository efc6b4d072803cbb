rtl/chk/mld_chk_add.v
rtl/chk/mld_chk_cmp.v
rtl/chk/mld_chk_lane.v
rtl/chk/mld_chk_tend.v
rtl/chk/mld_chk_walk.v
rtl/chk/mld_chk_row.v
rtl/chk/mld_chk_dump.v
rtl/chk/mld_chk.v

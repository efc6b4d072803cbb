rtl/cse/mld_cse_n2f.v
rtl/cse/mld_cse_fadd.v
rtl/cse/mld_cse_win_lane.v

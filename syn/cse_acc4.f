rtl/cse/mld_cse_fadd.v
rtl/cse/mld_cse_acc4.v

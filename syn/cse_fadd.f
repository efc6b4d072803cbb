rtl/cse/mld_cse_fadd.v

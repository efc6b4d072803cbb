rtl/vpu/mld_vpu_fadd.v
rtl/chk/mld_chk_cmp.v
rtl/vpu/mld_vpu_wwalk.v

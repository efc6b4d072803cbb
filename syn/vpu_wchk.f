rtl/vpu/mld_vpu_fadd.v
rtl/vpu/mld_vpu_wchk.v

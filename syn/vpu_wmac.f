rtl/pea/mld_pea_fma.v
rtl/vpu/mld_vpu_wmac.v

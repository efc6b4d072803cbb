rtl/pea/mld_pea_fma.v
rtl/pea/mld_pea_pe.v
rtl/pea/mld_pe_narrow.v
rtl/pea/mld_pe_wide.v
rtl/pea/mld_pea_bcast.v
rtl/pea/mld_pea_col.v
rtl/pea/mld_pea.v

rtl/pea/mld_pea_fma.v
rtl/pea/mld_pea_pe.v
rtl/pea/mld_pe_narrow.v

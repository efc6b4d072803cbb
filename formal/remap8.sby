[options]
mode prove
timeout 600
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --top remap_top -G DCOLS=8 -G ROWS=1 mld_rcv_map.v mld_pea.v mld_pea_bcast.v mld_pea_col.v mld_pe_narrow.v mld_pe_wide.v mld_pea_pe.v mld_pea_fma.v remap_top.sv
prep -top remap_top

[files]
../rtl/include/
../rtl/rcv/mld_rcv_map.v
../rtl/pea/mld_pea.v
../rtl/pea/mld_pea_bcast.v
../rtl/pea/mld_pea_col.v
../rtl/pea/mld_pe_narrow.v
../rtl/pea/mld_pe_wide.v
../rtl/pea/mld_pea_pe.v
../rtl/pea/mld_pea_fma.v
remap_top.sv

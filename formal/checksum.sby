[options]
mode bmc
timeout 1200
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --top checksum_top -G ROWS=1 -G DCOLS=3 -G MROWS=2 mld_pea.v mld_pea_bcast.v mld_pea_col.v mld_pe_narrow.v mld_pe_wide.v mld_pea_pe.v mld_pea_fma.v checksum_top.sv
prep -top checksum_top

[files]
../rtl/include/
../rtl/pea/mld_pea.v
../rtl/pea/mld_pea_bcast.v
../rtl/pea/mld_pea_col.v
../rtl/pea/mld_pe_narrow.v
../rtl/pea/mld_pe_wide.v
../rtl/pea/mld_pea_pe.v
../rtl/pea/mld_pea_fma.v
checksum_top.sv

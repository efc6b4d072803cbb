[options]
mode cover
timeout 600
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --top cse_rows_top -G ROWS=2 -G DCOLS=4 mld_cse.v mld_cse_acc4.v mld_cse_alane.v mld_cse_cstage.v mld_cse_fadd.v mld_cse_n2f.v mld_cse_split.v mld_cse_wcol.v mld_cse_win.v mld_cse_win_lane.v mld_fifo.v mld_ram_dp.v formal_reset.sv cse_rows_top.sv
prep -top cse_rows_top

[files]
../rtl/include/
../rtl/cse/mld_cse.v
../rtl/cse/mld_cse_acc4.v
../rtl/cse/mld_cse_alane.v
../rtl/cse/mld_cse_cstage.v
../rtl/cse/mld_cse_fadd.v
../rtl/cse/mld_cse_n2f.v
../rtl/cse/mld_cse_split.v
../rtl/cse/mld_cse_wcol.v
../rtl/cse/mld_cse_win.v
../rtl/cse/mld_cse_win_lane.v
../rtl/common/mld_fifo.v
../rtl/common/mld_ram_dp.v
formal_reset.sv
cse_rows_top.sv

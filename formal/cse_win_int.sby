[options]
mode bmc
timeout 1200
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --top cse_win_top -G DCOLS=1 -G TAPS=2 -G PIXELS=5 -G FP_ROWS=0 mld_cse_win.v mld_cse_win_lane.v mld_cse_fadd.v mld_cse_n2f.v mld_ram_dp.v formal_reset.sv cse_win_pkg.sv cse_win_top.sv
prep -top cse_win_top
memory_map cse_win_top/part_q cse_win_top/int_sum_q

[files]
../rtl/include/
../rtl/cse/mld_cse_win.v
../rtl/cse/mld_cse_win_lane.v
../rtl/cse/mld_cse_fadd.v
../rtl/cse/mld_cse_n2f.v
../rtl/common/mld_ram_dp.v
formal_reset.sv
cse_win_pkg.sv
cse_win_top.sv

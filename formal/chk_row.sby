[options]
mode prove
timeout 600
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --top chk_row_top -G DCOLS=3 mld_chk_row.v mld_chk_add.v mld_chk_cmp.v mld_acc_fadd.v formal_reset.sv chk_row_top.sv
prep -top chk_row_top

[files]
../rtl/include/
../rtl/chk/mld_chk_row.v
../rtl/chk/mld_chk_add.v
../rtl/chk/mld_chk_cmp.v
../rtl/acc/mld_acc_fadd.v
formal_reset.sv
chk_row_top.sv

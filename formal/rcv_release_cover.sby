[options]
mode cover
timeout 600
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I include --top mld_rcv -G DCOLS=8 -G SPM_KIB=64 mld_rcv.v mld_rcv_cnt.v mld_rcv_colrun.v mld_rcv_dec.v mld_rcv_err.v mld_rcv_fsm.v mld_rcv_map.v mld_rcv_chk_bind.sv formal_reset.sv rcv_release_chk.sv rcv_bind.sv
prep -top mld_rcv

[files]
../rtl/include/
../rtl/rcv/mld_rcv.v
../rtl/rcv/mld_rcv_cnt.v
../rtl/rcv/mld_rcv_colrun.v
../rtl/rcv/mld_rcv_dec.v
../rtl/rcv/mld_rcv_err.v
../rtl/rcv/mld_rcv_fsm.v
../rtl/rcv/mld_rcv_map.v
../rtl/rcv/mld_rcv_chk_bind.sv
formal_reset.sv
rcv_release_chk.sv
rcv_bind.sv

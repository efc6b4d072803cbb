[options]
mode prove
timeout 600
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I include --top mld_cmd_plan_store mld_cmd_plan_store.v formal_reset.sv store_release_chk.sv store_bind.sv
prep -top mld_cmd_plan_store

[files]
../rtl/include/
../rtl/cmd/mld_cmd_plan_store.v
formal_reset.sv
store_release_chk.sv
store_bind.sv

[options]
mode prove
timeout 600
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top crc_top mld_cmd_fetch.v crc_top.sv
prep -top crc_top

[files]
../rtl/include/mld_defs.vh
../rtl/include/mld_cmd_defs.vh
../rtl/cmd/mld_cmd_fetch.v
crc_top.sv

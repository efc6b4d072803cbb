[options]
mode prove
timeout 600
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top secded_top mld_secded_enc.v mld_secded_dec.v secded_top.sv
prep -top secded_top

[files]
../rtl/common/mld_secded_enc.v
../rtl/common/mld_secded_dec.v
secded_top.sv

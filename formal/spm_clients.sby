[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SPM_CHECK_SCRUB=0 -I include --top mld_spm -G SPM_KIB=64 mld_spm.v mld_spm_bank.v mld_spm_scrub.v mld_secded_enc.v mld_secded_dec.v ram_free.sv formal_reset.sv spm_arb_chk.sv spm_bind.sv
prep -flatten -top mld_spm
memory_map
techmap
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
../rtl/include/
../rtl/spm/mld_spm.v
../rtl/spm/mld_spm_bank.v
../rtl/spm/mld_spm_scrub.v
../rtl/common/mld_secded_enc.v
../rtl/common/mld_secded_dec.v
ram_free.sv
formal_reset.sv
spm_arb_chk.sv
spm_bind.sv

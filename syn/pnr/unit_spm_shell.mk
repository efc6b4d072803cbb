# Settings of the mld_spm shell

# Place the 16 routed banks as blocks
MLD_BLOCKS = spm_bank

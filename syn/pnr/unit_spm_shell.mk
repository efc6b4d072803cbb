# Settings of the mld_spm shell

# Place the 16 routed banks as blocks
MLD_BLOCKS = spm_bank

# Power the blocks through their M5 and M6 straps
# The default grid reaches macros on M4 only, where the fakeram pins are, and a routed block has its power
# pins on M5 and M6.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

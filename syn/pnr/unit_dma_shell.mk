# Settings of the mld_dma shell

# Place the transfer check, the store staging and the read channel as blocks
MLD_BLOCKS = dma_xchk dma_stage dma_r

# Power the blocks through their M5 and M6 straps
# The default grid reaches macros on M4 only, where the fakeram pins are, and a routed block has its power
# pins on M5 and M6.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

# Settings of the mld_dma shell

# Place the transfer check, the store staging and the read channel as blocks
MLD_BLOCKS = dma_xchk dma_stage dma_r

# Power the blocks from M6 straps through their M5 pins
# The default grid reaches macros on M4 only, where the fakeram pins are.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

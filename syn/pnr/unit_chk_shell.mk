# Settings of the mld_chk shell

# Place the checker lanes as blocks
MLD_BLOCKS = chk_lane

# Power the blocks from M6 straps through their M5 pins
# The default grid reaches macros on M4 only, where the fakeram pins are.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

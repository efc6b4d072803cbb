# Settings of the mld_feed shell

# Place the three operand streams as blocks
MLD_BLOCKS = feed_wld feed_row feed_win

# Power the blocks from M6 straps through their M5 pins
# The default grid reaches macros on M4 only, where the fakeram pins are.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

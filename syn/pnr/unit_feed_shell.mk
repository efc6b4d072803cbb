# Settings of the mld_feed shell

# Place the three operand streams as blocks
MLD_BLOCKS = feed_wld feed_row feed_win

# Power the blocks through their M5 and M6 straps
# The default grid reaches macros on M4 only, where the fakeram pins are, and a routed block has its power
# pins on M5 and M6.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

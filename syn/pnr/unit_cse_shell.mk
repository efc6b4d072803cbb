# Settings of the mld_cse shell

# Place the window sums, the checksum chain stages, the weight sum columns and the row sum lanes as blocks
MLD_BLOCKS = cse_win cse_cstage cse_wcol cse_alane

# Power the blocks from M6 straps through their M5 pins
# The default grid reaches macros on M4 only, where the fakeram pins are.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

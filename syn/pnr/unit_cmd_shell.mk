# Settings of the mld_cmd shell

# Place the planner and the descriptor check as blocks
MLD_BLOCKS = cmd_plan cmd_val

# Power the blocks from M6 straps through their M5 pins
# The default grid reaches macros on M4 only, where the fakeram pins are.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

# Settings of the mld_chk shell

# Place the checker lanes as blocks
MLD_BLOCKS = chk_lane

# Power the blocks through their M5 and M6 straps, as in the mld_spm shell
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

# Settings of the mld_vpu shell

# Place the post-processor lanes, the window MACs and the weight checks as blocks
MLD_BLOCKS = vpu_lane vpu_wmac vpu_wchk

# Power the blocks from M6 straps through their M5 pins
# The default grid reaches macros on M4 only, where the fakeram pins are.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

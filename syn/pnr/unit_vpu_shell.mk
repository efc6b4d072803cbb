# Settings of the mld_vpu shell

# Place the post-processor lanes, the window MACs and the weight checks as blocks
MLD_BLOCKS = vpu_lane vpu_wmac vpu_wchk

# Power the blocks through their M5 and M6 straps, as in the mld_spm shell
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

# Settings of the mld_spm shell

# Place the 16 routed banks as blocks
MLD_BLOCKS = spm_bank

# Power the blocks from M6 straps through their M5 pins
# The default grid reaches macros on M4 only, where the fakeram pins are.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

# Place the banks as a fixed array instead of running the macro placer
# The macro placer clusters the flat shell netlist first, and it had not finished that after 44 minutes
# (10 minutes of processor time) on the loaded machine.
export MACRO_PLACEMENT_TCL = $(MLD_ROOT)/syn/pnr/place_spm_banks.tcl

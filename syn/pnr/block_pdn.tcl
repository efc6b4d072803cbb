# Power grid of a block that a shell places

# Take the platform's block grid, with its pins on M5
source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# Connect the M4 power pins of the fakeram macros to the M5 stripes
# The block grid of the platform has no macro grid, so a block with macros failed its power check (PSM-0069).
define_pdn_grid -name {block_macro_grid_1} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {block_macro_grid_1} -layers {M4 M5}

define_pdn_grid -name {block_macro_grid_2} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {block_macro_grid_2} -layers {M4 M5}

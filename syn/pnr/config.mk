# Unit block template for the ASAP7 flow

export PLATFORM = asap7
export DESIGN_NAME = $(MLD_TOP)
export DESIGN_NICKNAME = $(MLD_UNIT)

export VERILOG_FILES = $(addprefix $(MLD_SRC)/,$(shell grep -v '^ *//' $(MLD_SRC)/rtl/mld_top.f))
export VERILOG_INCLUDE_DIRS = $(MLD_SRC)/rtl/include
export VERILOG_DEFINES = -D MLD_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(MLD_PARAMS)
export SDC_FILE = $(MLD_ROOT)/syn/pnr/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096
export ADDER_MAP_FILE :=

# Load the RAM macros for every unit
MLD_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
             fakeram7_128x64 fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
export ADDITIONAL_LEFS = $(foreach m,$(MLD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MLD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Sign off at the slow corner and check hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair hold with 20 ps to spare
# Repair runs on global-route parasitics, and the routed flop-to-output paths of mld_rcv and mld_cse_wcol then
# lost up to 6 ps at the fast corner.
export HOLD_SLACK_MARGIN = 20

export CORE_UTILIZATION = $(MLD_UTIL)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(MLD_DENSITY)

export NUM_CORES = 2

# Add a unit's own settings where it has them
-include $(MLD_ROOT)/syn/pnr/unit_$(MLD_UNIT).mk

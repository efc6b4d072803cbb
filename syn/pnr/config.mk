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
             fakeram7_128x64 fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
             fakeregfile_32x46 fakeregfile_128x64
MLD_MACRO_LIBS = $(foreach m,$(MLD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Load the abstracts of the routed units that a shell names in MLD_BLOCKS
MLD_BLOCK_DIRS = $(foreach b,$(MLD_BLOCKS),$(MLD_ROOT)/build/pnr/$(b)/results/$(PLATFORM)/$(b)/base)

# Synthesize a shell without the block views and hand its netlist to the flow
# The slang frontend keeps the RTL parameters on every block instance, and the hierarchy check of the flow refuses
# them against the liberty view of a routed block. run_unit.sh therefore synthesizes the shell first with the RTL
# blocks as black boxes (MLD_SHELL_PASS=netlist), strips the parameters and passes the netlist in MLD_NETLIST.
ifeq ($(MLD_SHELL_PASS),netlist)
MLD_BLOCK_DIRS =
export SYNTH_BLACKBOXES = $(MLD_BLOCK_TOPS)
endif
export SYNTH_NETLIST_FILES = $(MLD_NETLIST)
MLD_BLOCK_LEFS = $(foreach d,$(MLD_BLOCK_DIRS),$(wildcard $(d)/mld_*.lef))
MLD_BLOCK_WC_LIBS = $(foreach d,$(MLD_BLOCK_DIRS),$(wildcard $(d)/mld_*_WC.lib))
MLD_BLOCK_BC_LIBS = $(foreach d,$(MLD_BLOCK_DIRS),$(wildcard $(d)/mld_*_BC.lib))

export ADDITIONAL_LEFS = $(foreach m,$(MLD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef) $(MLD_BLOCK_LEFS)
export ADDITIONAL_LIBS = $(MLD_MACRO_LIBS) $(MLD_BLOCK_WC_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Sign off at the slow corner and check hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(MLD_MACRO_LIBS) $(MLD_BLOCK_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(MLD_MACRO_LIBS) $(MLD_BLOCK_BC_LIBS)

# Repair hold with 20 ps to spare
# Repair runs on global-route parasitics, and the routed flop-to-output paths of mld_rcv and mld_cse_wcol then
# lost up to 6 ps at the fast corner.
export HOLD_SLACK_MARGIN = 20

export CORE_UTILIZATION = $(MLD_UTIL)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(MLD_DENSITY)

export NUM_CORES = 2

# Route a block of a shell up to M5 only, with its power pins on M5
# The abstract of a routed block obstructs every layer that the block uses, and the shell grid reaches the block
# from M6. The bank routed up to M7 with its power pins on M6 stopped the shell grid (PDN-0006).
MLD_SHELL_OF = $(shell grep -lE '^MLD_BLOCKS *=.*\b$(MLD_UNIT)\b' $(MLD_ROOT)/syn/pnr/unit_*.mk 2> /dev/null)
ifneq ($(MLD_SHELL_OF),)
export PDN_TCL = $(MLD_ROOT)/syn/pnr/block_pdn.tcl
export MAX_ROUTING_LAYER = M5
endif

# Add a unit's own settings where it has them
-include $(MLD_ROOT)/syn/pnr/unit_$(MLD_UNIT).mk

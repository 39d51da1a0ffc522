# Cuyuni-WS layout on ASAP7 at the layout size, either build

export DESIGN_NAME = cws_top
export DESIGN_NICKNAME = cws_top
export PLATFORM = asap7

# Synthesized netlist and constraints
SYNTH_NETLIST_FILES ?= $(dir $(DESIGN_CONFIG))../build/synth/layout/cws_top.v
export SYNTH_NETLIST_FILES
export SDC_FILE = $(dir $(DESIGN_CONFIG))layout.sdc

# RAM macros at the layout size, one a line. Both builds use this file,
# and only the register-file banks are large enough for macros here.
LAYOUT_MACROS = fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners. The macro library has one corner only, so the
# banks keep the same timing at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The block holds some 9,000 port bits and mostly flops and wide
# multiplexers, so the core is kept loose for the router.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2

# Placement
# Hold repair pads every input and many short paths between registers,
# so the cells are spread to leave room beside them.
export PLACE_DENSITY = 0.45

# Repair
export TNS_END_PERCENT = 100
# Hold is repaired on placement and global-route wires but signed off on
# extracted ones, so the repair aims 10 ps past zero to cover the change.
export HOLD_SLACK_MARGIN = 10

# Cuyuni-WS load-store unit layout on ASAP7 at the layout size

export DESIGN_NAME = cws_lsu
export DESIGN_NICKNAME = cws_lsu
export PLATFORM = asap7

# Synthesized netlist and constraints
SYNTH_NETLIST_FILES ?= $(dir $(DESIGN_CONFIG))../build/synth/layout-lsu/cws_lsu.v
export SYNTH_NETLIST_FILES
export SDC_FILE = $(dir $(DESIGN_CONFIG))lsu_layout.sdc

# RAM macros: four for the L1 data array, one for each of the 16 shared
# memory banks
LAYOUT_MACROS = fakeram7_256x256 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners. The macro libraries have one corner only, so the
# RAMs keep the same timing at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The 1,024-bit line runs between the L1 macros, the fill buffer and the
# PMT, so the core is kept loose for the router and the macros get a wide
# halo for their pins.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 4 4

# Placement
export PLACE_DENSITY = 0.45

# Repair
export TNS_END_PERCENT = 100
# Hold is repaired on placement and global-route wires but signed off on
# extracted ones, so the repair aims 10 ps past zero to cover the change.
export HOLD_SLACK_MARGIN = 10

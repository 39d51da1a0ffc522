# Cuyuni-WS layout on ASAP7, stack build at the layout size

export DESIGN_NAME = cws_top
export DESIGN_NICKNAME = cws_top
export PLATFORM = asap7

# Synthesized netlist and constraints
SYNTH_NETLIST_FILES ?= $(dir $(DESIGN_CONFIG))../build/synth/layout/cws_top.v
export SYNTH_NETLIST_FILES
export SDC_FILE = $(dir $(DESIGN_CONFIG))layout.sdc

# Register-file banks
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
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

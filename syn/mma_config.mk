# Cuyuni-WS matrix-multiply-accumulate unit layout on ASAP7 at the layout size

export DESIGN_NAME = cws_mma
export DESIGN_NICKNAME = cws_mma
export PLATFORM = asap7

# Synthesized netlist and constraints
SYNTH_NETLIST_FILES ?= $(dir $(DESIGN_CONFIG))../build/synth/layout-mma/cws_mma.v
export SYNTH_NETLIST_FILES
export SDC_FILE = $(dir $(DESIGN_CONFIG))mma_layout.sdc

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# Floorplan
# The request port brings three operand rows of 512 bits and the result
# row leaves on another 512, so the core is kept loose for the pins and the
# router.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Placement
export PLACE_DENSITY = 0.45

# Repair
export TNS_END_PERCENT = 100
# Hold is repaired on placement and global-route wires but signed off on
# extracted ones, so the repair aims 10 ps past zero to cover the change.
export HOLD_SLACK_MARGIN = 10

# ORFS design configuration for unit layout

# Take the run from the environment set by mk/pnr.mk
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_RUN)
export VERILOG_FILES = $(PNR_FILES)
export VERILOG_INCLUDE_DIRS = $(PNR_ROOT)/rtl/include
export VERILOG_DEFINES = -DZR_CFG_LANES=$(PNR_LANES) $(PNR_DEFINES)
export VERILOG_TOP_PARAMS = $(PNR_PARAMS)
export SDC_FILE = $(PNR_ROOT)/syn/pnr/constraints.sdc

# Read with slang and map with the flow's own ABC pass
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = $(PNR_ROM_BITS)
export ADDER_MAP_FILE =

# Slow corner for optimization, fast corner for hold, RVT only
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(PNR_MACRO_LIBS_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(PNR_MACRO_LIBS_BC)

# Tiles of the unit left as black boxes, placed as macros from their own
# runs. Their Liberty models enter only the corners above, not LIB_FILES,
# because Yosys would check the parameters of each tile instance against
# the Liberty cell before blackbox.tcl can remove them.
# A halo of 6 um leaves rows between the tiles and along the die edge, where
# the cells at the tile and unit ports are placed. With 2 um the rows were
# cut away there, and detailed placement failed on the port registers.
export MACRO_PLACE_HALO = 6 6
export GDS_ALLOW_EMPTY = fake.*
ifneq ($(strip $(PNR_BLACKBOXES)),)
export SYNTH_BLACKBOXES = $(PNR_BLACKBOXES)
export SYNTH_CANONICALIZE_TCL = $(PNR_ROOT)/syn/pnr/blackbox.tcl
export ADDITIONAL_LEFS = $(PNR_MACRO_LEFS)
export PDN_TCL = $(PNR_ROOT)/syn/pnr/pdn_parent.tcl

# Let the tiles sit anywhere in the core. With the default boundary weight
# the macro placer pushed them onto the die edge, so the port registers were
# left in thin strips along the edge, the clock reached them through long
# wires across the tiles, and hold repair at the ports ran out of buffers.
export RTLMP_BOUNDARY_WT = 0

# The tiles have no GDS of their own in the merged layout
empty :=
space := $(empty) $(empty)
export GDS_ALLOW_EMPTY = $(subst $(space),|,fake.* $(strip $(PNR_BLACKBOXES)))
endif

# A tile keeps its grid and its routing at M5 and below, with the grid as
# pins on M5, so that the straps of the parent on M6 cross it and connect
# to it. A tile with tiles of its own takes the grid of a parent, which has
# its pins on M6, and routes up to M6, so that its parent crosses it on M7.
ifeq ($(PNR_TILE),1)
ifeq ($(strip $(PNR_BLACKBOXES)),)
export PDN_TCL = $(FLOW_HOME)/platforms/asap7/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
else
export MAX_ROUTING_LAYER = M6
endif
endif

# Floorplan and placement
export CORE_UTILIZATION = $(PNR_UTILIZATION)
export PLACE_DENSITY = $(PNR_DENSITY)
export DONT_BUFFER_PORTS = $(PNR_DONT_BUFFER_PORTS)
export TNS_END_PERCENT = 100

# Repair hold to 10 ps over zero, so that routed parasitics leave no
# violation at the fast corner
export HOLD_SLACK_MARGIN = 10

# ORFS design configuration for unit synthesis

# Take the unit from the environment set by mk/syn.mk
export PLATFORM = asap7
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_UNIT)
export VERILOG_FILES = $(SYN_FILES)
export VERILOG_INCLUDE_DIRS = $(SYN_ROOT)/rtl/include
export VERILOG_DEFINES = -DZR_CFG_LANES=$(SYN_LANES) $(SYN_DEFINES)
export VERILOG_TOP_PARAMS = $(SYN_PARAMS)
export SDC_FILE = $(SYN_ROOT)/syn/constraints.sdc

# Read with slang and map with the flow's own ABC pass
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Slow corner, RVT only
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Refuse any memory over the limit, which is raised only for a unit whose
# large memory is a constant table
export SYNTH_MEMORY_MAX_BITS = $(SYN_ROM_BITS)

# Map adders through ABC, not the platform full-adder cells
export ADDER_MAP_FILE =

# Keep the listed modules as their own hierarchy, so that ABC maps each alone
ifneq ($(strip $(SYN_KEEP)),)
export SYNTH_CANONICALIZE_TCL = $(SYN_ROOT)/syn/keep.tcl
endif

# Leave the listed modules as black boxes, timed through a model of their tile
ifneq ($(strip $(SYN_BLACKBOXES)),)
ifneq ($(strip $(SYN_KEEP)),)
$(error a run can either keep modules or leave them as black boxes)
endif
export SYNTH_BLACKBOXES = $(SYN_BLACKBOXES)
export SYNTH_CANONICALIZE_TCL = $(SYN_ROOT)/syn/blackbox.tcl
endif

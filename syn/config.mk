export PLATFORM = asap7
export DESIGN_NAME = omr_$(OMR_UNIT)
export DESIGN_NICKNAME = omr_$(OMR_UNIT)

# SOURCES
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(shell $(OMR_ROOT)/scripts/flatten_list.sh $(OMR_ROOT)/rtl/omr_top.f | grep -v '^+incdir')
export VERILOG_INCLUDE_DIRS = $(OMR_ROOT)/rtl/include
export VERILOG_DEFINES = -D OMR_ASAP7_MACROS
export SYNTH_CANONICALIZE_TCL = $(OMR_ROOT)/syn/keep_units.tcl

# FULL-SIZE PARAMETERS
# SPAN and LATENCY are the values omr_matrix derives for 48 x 56 cores.
ifeq ($(OMR_UNIT),core)
export VERILOG_TOP_PARAMS = BUFFER_DEPTH 8
else ifeq ($(OMR_UNIT),periphery)
export VERILOG_TOP_PARAMS = CORE_ROWS 48 CORE_COLS 56 NUM_TAGS 32 MAX_LATENCY 500
else ifeq ($(OMR_UNIT),column)
export VERILOG_TOP_PARAMS = CORE_ROWS 48 BUFFER_DEPTH 8 NUM_TAGS 32 SPAN 12
export SYNTH_BLACKBOXES = omr_core
else ifeq ($(OMR_UNIT),broadcast)
export VERILOG_TOP_PARAMS = CORE_COLS 56 SPAN 12 LATENCY 3
else ifeq ($(OMR_UNIT),hit_or)
export VERILOG_TOP_PARAMS = CORE_COLS 56 SPAN 12
else
$(error OMR_UNIT must be core, periphery, column, broadcast or hit_or)
endif

# SYNTHESIS
export SDC_FILE = $(OMR_ROOT)/syn/constraints.sdc
export ABC_CLOCK_PERIOD_IN_PS = 3125
export SYNTH_HIERARCHICAL = 0
export SYNTH_MEMORY_MAX_BITS = 4096
export ADDER_MAP_FILE :=

# MACROS AND CORNERS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

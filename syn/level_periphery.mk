export DIE_AREA = 0 0 22400 340
export CORE_AREA = 5 5 22395 335

# ROWS
# Rows only in the boxes of syn/level_periphery.tcl. Every detailed placement
# first moves stray cells into the nearest box (syn/level_legalize.tcl),
# because two cells of the strip were left out of reach of the legalizer.
export POST_FLOORPLAN_TCL = $(OMR_ROOT)/syn/level_rows.tcl
export PRE_DETAIL_PLACE_TCL = $(OMR_ROOT)/syn/level_legalize.tcl

# STRIP CLOCK
# The tree runs from the clock pin over the merge root to both ends of the
# strip on M6 and M7, with a buffer every 100 um, and is balanced to the
# macros' clock pins through the insertion delays of their timing models.
# syn/level_clock_check.tcl stops the run after clock-tree synthesis when the
# tree misses the budgets of the SDC. The flow unsets SDC_FILE after
# synthesis, so the check finds the SDC under a name of its own.
export MIN_CLK_ROUTING_LAYER = M6
export CTS_BUF_DISTANCE = 100
export OMR_CTS_HOOK := $(OMR_ROOT)/syn/level_clock_tree.tcl
export OMR_ROUTE_HOOK := $(PRE_GLOBAL_ROUTE_TCL)
export PRE_CTS_TCL = $(OMR_ROOT)/syn/level_legalize.tcl
export PRE_GLOBAL_ROUTE_TCL = $(OMR_ROOT)/syn/level_legalize.tcl
export POST_CTS_TCL = $(OMR_ROOT)/syn/level_clock_check.tcl
export OMR_CLOCK_SDC = $(SDC_FILE)

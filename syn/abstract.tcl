# The abstract of the flow blocks every layer that a unit uses over its whole
# area, which hides the unit's power pins from the grid of its parent. It is
# written again here with the unit's own shapes as obstructions.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
write_abstract_lef $::env(RESULTS_DIR)/$::env(DESIGN_NAME).lef

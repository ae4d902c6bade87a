# The sign-off report of a finished run, taken again from its final layout
# and the parasitics extracted at the end of that run.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
source $::env(OMR_ROOT)/syn/signoff_report.tcl

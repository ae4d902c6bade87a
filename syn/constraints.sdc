# READOUT CLOCK
# ASAP7 libraries work in picoseconds.
set period 3125
create_clock -name clk -period $period [get_ports clk_i]

# Before clock tree synthesis the clock is ideal. The uncertainty stands for
# the skew and jitter that the tree will add.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# The crossing strobe is a one-in-eight enable made from clk, so every path is
# single-cycle and no multicycle path is declared.

# RESET
# A unit with a reset synchronizer of its own takes rst_ni asynchronously, so
# the port is a false path. The pixel region and the periphery's macros take
# their reset from the synchronizer of their parent, so there rst_ni is timed
# like a data input, and the parent times recovery and removal into them
# through their timing models. Before clock-tree synthesis the reset nets are
# not buffered and the clock is ideal, so the asynchronous pins of the flops
# are left out until then. The hook of make pnr at clock-tree synthesis
# (syn/cts_hook.tcl) removes that exception, and recovery and removal are
# timed from there on at both corners.
set reset_sync [expr {[info exists ::env(OMR_RESET_SYNC)] ? $::env(OMR_RESET_SYNC) : 1}]
if { $reset_sync } {
  set_false_path -from [get_ports rst_ni]
}
set_false_path -to [all_registers -async_pins]

# PORT DELAYS
# Every neighbour of a unit launches from a register on the same clock and
# captures into a register. Each side of a boundary gets 40 % of the period,
# so 20 % is left for the routed wire between them.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
if { $reset_sync } {
  set data_inputs [delete_from_list $data_inputs [get_ports rst_ni]]
}
set io_max [expr {0.4 * $period}]

# The earliest arrival at an input is a neighbour's flop, whose clock has
# passed the parent's tree and a tree inside the neighbour like this unit's
# own. The input budget is therefore the smallest clock insertion delay of a
# hardened unit at the fast corner, taken as 40 ps, plus a flop's
# clock-to-output time at that corner (about 30 ps). A budget of 30 ps alone
# would lie inside the unit's own insertion delay and buffer nearly every
# input bit for hold. The parent times the real paths through the macro
# models with its own clock tree and repairs any hold left there. A
# receiving flop needs no hold time beyond its own.
set parent_insertion_min 40
set input_min [expr {30 + $parent_insertion_min}]
set output_min 0

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Ports see a small driver and the load of a few gate inputs (fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

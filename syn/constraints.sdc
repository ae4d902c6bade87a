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
# rst_ni is asserted asynchronously and released through a synchronizer
# inside every unit. Before placement the reset nets are not buffered, so
# their recovery and removal checks are left to the placed design.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]

# PORT DELAYS
# Every neighbour of a unit launches from a register on the same clock and
# captures into a register. Each side of a boundary gets 40 % of the period,
# so 20 % is left for the routed wire between them.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set io_max [expr {0.4 * $period}]

# The fastest launch is a flop's clock-to-output time at the fast corner
# (about 30 ps), and a receiving flop needs no hold time beyond its own.
set input_min 30
set output_min 0

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Ports see a small driver and the load of a few gate inputs (fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

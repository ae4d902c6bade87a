# Hook of make pnr at clock-tree synthesis, before the tree is built.
# From here on the clock is propagated and the reset nets are buffered, so the
# exception that kept the asynchronous pins of the flops out of timing is
# removed: recovery and removal from each unit's reset synchronizer to its
# flops are repaired and reported like setup and hold. The reset port stays a
# false path.
unset_path_exceptions -to [all_registers -async_pins]
source $::env(OMR_ROOT)/syn/repair_buffers.tcl

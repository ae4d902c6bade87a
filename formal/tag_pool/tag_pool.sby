[tasks]
pool8 pool
pool12 pool
pool64 pool
trigger8 trigger

[options]
mode prove

[engines]
abc pdr

[script]
pool8: read_slang -D SYNTHESIS -D FORMAL -I . -G NUM_TAGS=8 --top omr_tag_pool_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tag_pool.sv omr_tag_pool_harness.sv
pool12: read_slang -D SYNTHESIS -D FORMAL -I . -G NUM_TAGS=12 --top omr_tag_pool_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tag_pool.sv omr_tag_pool_harness.sv
pool64: read_slang -D SYNTHESIS -D FORMAL -I . -G NUM_TAGS=64 --top omr_tag_pool_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tag_pool.sv omr_tag_pool_harness.sv
pool: prep -top omr_tag_pool_harness
# The event-order FIFO is cut out, so its fill count and outputs are free.
trigger: read_slang -D SYNTHESIS -D FORMAL -I . -G NUM_TAGS=8 --top omr_trigger_tag_harness --blackboxed-module omr_event_fifo omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tag_pool.sv omr_event_fifo.sv omr_trigger_manager.sv omr_trigger_tag_harness.sv
trigger: cutpoint -blackbox
trigger: prep -top omr_trigger_tag_harness

[files]
../../rtl/include/omr_assert.svh
../../rtl/pkg/omr_pkg.sv
../../rtl/wrap/omr_tmr_copy.sv
../../rtl/wrap/omr_tmr_reg.sv
../../rtl/periph/omr_tag_pool.sv
../../rtl/periph/omr_event_fifo.sv
../../rtl/periph/omr_trigger_manager.sv
omr_tag_pool_harness.sv
omr_trigger_tag_harness.sv

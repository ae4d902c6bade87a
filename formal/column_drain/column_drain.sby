[tasks]
drain2 drain
drain3 drain
drain4 drain
fair2 fair
fair2_cover faircover
flush2 drain
flush3 drain
head3 head
head4 head
head8 head
flushhead4 head

[options]
mode prove
drain: depth 2
fair: depth 20
faircover: mode cover
faircover: depth 24
head: depth 3

[engines]
drain: smtbmc bitwuzla
fair: smtbmc bitwuzla
faircover: smtbmc bitwuzla
head: smtbmc yices

[script]
drain2: read_slang -D SYNTHESIS -D FORMAL -I . -G STAGES=2 --top omr_column_drain_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tmr_skid.sv omr_column_stage.sv omr_column_drain_harness.sv
drain3: read_slang -D SYNTHESIS -D FORMAL -I . -G STAGES=3 --top omr_column_drain_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tmr_skid.sv omr_column_stage.sv omr_column_drain_harness.sv
drain4: read_slang -D SYNTHESIS -D FORMAL -I . -G STAGES=4 --top omr_column_drain_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tmr_skid.sv omr_column_stage.sv omr_column_drain_harness.sv
# With no back-pressure and busy token holders a token offered to a stage is
# taken at most 11 clocks after the clock it is first offered in, and a record
# leaves within 9 clocks. Both worst cases begin when the upper core takes
# token C while its token B still waits in its main skid entry, one clock
# after the lower core took token A. The lower core holds A and then B for
# three records each. The first record of C fills the upper core's skid
# buffer, its second enters 4 clocks later, and its third record and token C
# follow once the lower core lets go of B. Token D, offered by the head from
# the clock after C was taken, is taken 11 clocks later, and the first record
# of C leaves 9 clocks after it entered. The cover task reaches both.
fair2: read_slang -D SYNTHESIS -D FORMAL -I . -G STAGES=2 -G FAIR=1 -G BOUND=9 -G TAKE_BOUND=11 --top omr_column_drain_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tmr_skid.sv omr_column_stage.sv omr_column_drain_harness.sv
fair2_cover: read_slang -D SYNTHESIS -D FORMAL -I . -G STAGES=2 -G FAIR=1 -G BOUND=9 -G TAKE_BOUND=11 --top omr_column_drain_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tmr_skid.sv omr_column_stage.sv omr_column_drain_harness.sv
# A flush may come on any clock, with everything in flight.
flush2: read_slang -D SYNTHESIS -D FORMAL -I . -G STAGES=2 -G FLUSH=1 --top omr_column_drain_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tmr_skid.sv omr_column_stage.sv omr_column_drain_harness.sv
flush3: read_slang -D SYNTHESIS -D FORMAL -I . -G STAGES=3 -G FLUSH=1 --top omr_column_drain_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tmr_skid.sv omr_column_stage.sv omr_column_drain_harness.sv
head3: read_slang -D SYNTHESIS -D FORMAL -I . -G NUM_TAGS=3 --top omr_column_head_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_reset_sync.sv omr_column_head.sv omr_column_head_harness.sv
head4: read_slang -D SYNTHESIS -D FORMAL -I . -G NUM_TAGS=4 --top omr_column_head_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_reset_sync.sv omr_column_head.sv omr_column_head_harness.sv
head8: read_slang -D SYNTHESIS -D FORMAL -I . -G NUM_TAGS=8 --top omr_column_head_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_reset_sync.sv omr_column_head.sv omr_column_head_harness.sv
flushhead4: read_slang -D SYNTHESIS -D FORMAL -I . -G NUM_TAGS=4 -G FLUSH=1 --top omr_column_head_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_reset_sync.sv omr_column_head.sv omr_column_head_harness.sv
drain: prep -top omr_column_drain_harness
fair: prep -top omr_column_drain_harness
faircover: prep -top omr_column_drain_harness
head: prep -top omr_column_head_harness

[files]
../../rtl/include/omr_assert.svh
../../rtl/pkg/omr_pkg.sv
../../rtl/wrap/omr_tmr_copy.sv
../../rtl/wrap/omr_tmr_reg.sv
../../rtl/wrap/omr_skid.sv
../../rtl/wrap/omr_tmr_skid.sv
../../rtl/matrix/omr_column_stage.sv
../../rtl/wrap/omr_reset_sync.sv
../../rtl/matrix/omr_column_head.sv
omr_column_drain_harness.sv
omr_column_head_harness.sv

[tasks]
node
tree3
tree4

[options]
node: mode prove
tree3: mode bmc
tree3: depth 9
tree4: mode bmc
tree4: depth 8

[engines]
node: abc pdr
tree3: smtbmc yices
tree4: smtbmc yices

[script]
node: read_slang -D SYNTHESIS -D FORMAL -I . -G LEAVES=2 -G SEQ_W=3 -G SLOT_W=2 --top omr_merge_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tmr_skid.sv omr_seu_gather.sv omr_merge_node.sv omr_merge_tree.sv omr_merge_harness.sv
tree3: read_slang -D SYNTHESIS -D FORMAL -I . -G LEAVES=3 -G SEQ_W=2 -G SLOT_W=3 -G KEY_ONLY=1 --top omr_merge_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tmr_skid.sv omr_seu_gather.sv omr_merge_node.sv omr_merge_tree.sv omr_merge_harness.sv
tree4: read_slang -D SYNTHESIS -D FORMAL -I . -G LEAVES=4 -G SEQ_W=2 -G SLOT_W=3 -G KEY_ONLY=1 --top omr_merge_harness omr_pkg.sv omr_tmr_copy.sv omr_tmr_reg.sv omr_tmr_skid.sv omr_seu_gather.sv omr_merge_node.sv omr_merge_tree.sv omr_merge_harness.sv
prep -top omr_merge_harness

[files]
../../rtl/include/omr_assert.svh
../../rtl/pkg/omr_pkg.sv
../../rtl/wrap/omr_tmr_copy.sv
../../rtl/wrap/omr_tmr_reg.sv
../../rtl/wrap/omr_tmr_skid.sv
../../rtl/wrap/omr_seu_gather.sv
../../rtl/periph/omr_merge_node.sv
../../rtl/periph/omr_merge_tree.sv
omr_merge_harness.sv

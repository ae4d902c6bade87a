${OMR_ROOT}/rtl/periph/omr_merge_node.sv
${OMR_ROOT}/rtl/periph/omr_merge_tree.sv
${OMR_ROOT}/formal/merge_node/omr_merge_harness.sv
${OMR_ROOT}/dv/tests/merge_tree_props/tb_merge_tree_props.sv

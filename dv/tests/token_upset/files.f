${OMR_ROOT}/rtl/matrix/omr_column_stage.sv
${OMR_ROOT}/rtl/matrix/omr_column_head.sv
${OMR_ROOT}/rtl/periph/omr_eoc_fifo.sv
${OMR_ROOT}/rtl/periph/omr_merge_node.sv
${OMR_ROOT}/rtl/periph/omr_merge_tree.sv
${OMR_ROOT}/rtl/periph/omr_event_builder.sv
${OMR_ROOT}/dv/tests/token_upset/tb_token_upset.sv

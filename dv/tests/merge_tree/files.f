+incdir+${OMR_ROOT}/dv/tests/event_builder
${OMR_ROOT}/rtl/periph/omr_eoc_fifo.sv
${OMR_ROOT}/rtl/periph/omr_merge_node.sv
${OMR_ROOT}/rtl/periph/omr_merge_tree.sv
${OMR_ROOT}/rtl/periph/omr_event_builder.sv
${OMR_ROOT}/dv/bind/omr_builder_timing_bind.sv
${OMR_ROOT}/dv/tests/event_builder/tb_event_model_pkg.sv
${OMR_ROOT}/dv/tests/merge_tree/tb_stall.sv
${OMR_ROOT}/dv/tests/merge_tree/tb_merge_tree.sv

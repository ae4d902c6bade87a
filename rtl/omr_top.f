-f ${OMR_ROOT}/rtl/omr_rtl.f
${OMR_ROOT}/rtl/matrix/omr_pixel_region.sv
${OMR_ROOT}/rtl/matrix/omr_core_config.sv
${OMR_ROOT}/rtl/matrix/omr_core_readout.sv
${OMR_ROOT}/rtl/matrix/omr_core.sv
${OMR_ROOT}/rtl/matrix/omr_column_stage.sv
${OMR_ROOT}/rtl/matrix/omr_column_head.sv
${OMR_ROOT}/rtl/matrix/omr_column.sv
${OMR_ROOT}/rtl/matrix/omr_broadcast.sv
${OMR_ROOT}/rtl/matrix/omr_edge_or.sv
${OMR_ROOT}/rtl/matrix/omr_hit_or.sv
${OMR_ROOT}/rtl/matrix/omr_matrix.sv
${OMR_ROOT}/rtl/periph/omr_cmd_decoder.sv
${OMR_ROOT}/rtl/periph/omr_tag_pool.sv
${OMR_ROOT}/rtl/periph/omr_event_fifo.sv
${OMR_ROOT}/rtl/periph/omr_trigger_manager.sv
${OMR_ROOT}/rtl/periph/omr_global_regs.sv
${OMR_ROOT}/rtl/periph/omr_cal_sequencer.sv
${OMR_ROOT}/rtl/periph/omr_adc_sequencer.sv
${OMR_ROOT}/rtl/periph/omr_eoc_fifo.sv
${OMR_ROOT}/rtl/periph/omr_merge_node.sv
${OMR_ROOT}/rtl/periph/omr_merge_tree.sv
${OMR_ROOT}/rtl/periph/omr_event_builder.sv
${OMR_ROOT}/rtl/periph/omr_record_coder.sv
${OMR_ROOT}/rtl/periph/omr_bit_packer.sv
${OMR_ROOT}/rtl/periph/omr_formatter.sv
${OMR_ROOT}/rtl/periph/omr_block_fifo.sv
${OMR_ROOT}/rtl/periph/omr_lane_tx.sv
${OMR_ROOT}/rtl/periph/omr_lanes.sv
${OMR_ROOT}/rtl/periph/omr_loss_sum.sv
${OMR_ROOT}/rtl/omr_periphery.sv
${OMR_ROOT}/rtl/omr_top.sv

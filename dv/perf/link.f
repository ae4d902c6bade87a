-f ${OMR_ROOT}/rtl/omr_rtl.f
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
${OMR_ROOT}/dv/tests/formatter/fmt_tb_pkg.sv
${OMR_ROOT}/dv/tests/lanes/lane_rx_pkg.sv
${OMR_ROOT}/dv/perf/omr_perf_pkg.sv
${OMR_ROOT}/dv/perf/omr_perf_link_pkg.sv
${OMR_ROOT}/dv/perf/tb_perf_link.sv

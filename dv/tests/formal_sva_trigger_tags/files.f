${OMR_ROOT}/rtl/periph/omr_tag_pool.sv
${OMR_ROOT}/rtl/periph/omr_event_fifo.sv
${OMR_ROOT}/rtl/periph/omr_trigger_manager.sv
${OMR_ROOT}/formal/tag_pool/omr_trigger_tag_harness.sv
${OMR_ROOT}/dv/tests/formal_sva_trigger_tags/tb_formal_sva_trigger_tags.sv

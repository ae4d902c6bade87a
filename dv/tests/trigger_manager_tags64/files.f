${OMR_ROOT}/rtl/periph/omr_tag_pool.sv
${OMR_ROOT}/rtl/periph/omr_event_fifo.sv
${OMR_ROOT}/rtl/periph/omr_trigger_manager.sv
${OMR_ROOT}/dv/tests/trigger_manager/tm_model_pkg.sv
${OMR_ROOT}/dv/tests/trigger_manager/tb_trigger_manager.sv
${OMR_ROOT}/dv/tests/trigger_manager_tags64/tb_trigger_manager_tags64.sv

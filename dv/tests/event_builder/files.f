+incdir+${OMR_ROOT}/dv/tests/event_builder
${OMR_ROOT}/rtl/periph/omr_event_builder.sv
${OMR_ROOT}/dv/bind/omr_builder_timing_bind.sv
${OMR_ROOT}/dv/tests/event_builder/tb_event_model_pkg.sv
${OMR_ROOT}/dv/tests/event_builder/tb_event_builder.sv

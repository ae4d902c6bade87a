${OMR_ROOT}/rtl/matrix/omr_pixel_region.sv
${OMR_ROOT}/rtl/matrix/omr_core_config.sv
${OMR_ROOT}/rtl/matrix/omr_core_readout.sv
${OMR_ROOT}/rtl/matrix/omr_column_stage.sv
${OMR_ROOT}/rtl/matrix/omr_core.sv

+incdir+${OMR_ROOT}/dv/tests/bcast_upset
${OMR_ROOT}/rtl/matrix/omr_pixel_region.sv
${OMR_ROOT}/rtl/matrix/omr_core_config.sv
${OMR_ROOT}/rtl/matrix/omr_core_readout.sv
${OMR_ROOT}/rtl/matrix/omr_column_stage.sv
${OMR_ROOT}/rtl/matrix/omr_core.sv
${OMR_ROOT}/rtl/matrix/omr_column_head.sv
${OMR_ROOT}/rtl/matrix/omr_column.sv
${OMR_ROOT}/dv/tests/column_bcast_upset/tb_column_bcast_upset.sv

+incdir+${OMR_ROOT}/dv/tests/column
${OMR_ROOT}/rtl/matrix/omr_core_readout.sv
${OMR_ROOT}/rtl/matrix/omr_column_stage.sv
${OMR_ROOT}/rtl/matrix/omr_column_head.sv
${OMR_ROOT}/dv/tests/column/tb_column.sv

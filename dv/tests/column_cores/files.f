+incdir+${OMR_ROOT}/dv/tests/column
-f ${OMR_ROOT}/dv/tests/core/core.f
${OMR_ROOT}/rtl/matrix/omr_column_head.sv
${OMR_ROOT}/rtl/matrix/omr_column.sv
${OMR_ROOT}/dv/tests/column_cores/tb_column_cores.sv

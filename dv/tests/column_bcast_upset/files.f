+incdir+${OMR_ROOT}/dv/tests/bcast_upset
-f ${OMR_ROOT}/dv/tests/core/core.f
${OMR_ROOT}/rtl/matrix/omr_column_head.sv
${OMR_ROOT}/rtl/matrix/omr_column.sv
${OMR_ROOT}/dv/tests/column_bcast_upset/tb_column_bcast_upset.sv

-f ${OMR_ROOT}/rtl/omr_rtl.f
-f ${OMR_ROOT}/dv/tests/core/core.f
${OMR_ROOT}/rtl/matrix/omr_column_head.sv
${OMR_ROOT}/rtl/matrix/omr_column.sv
${OMR_ROOT}/rtl/matrix/omr_broadcast.sv
${OMR_ROOT}/rtl/matrix/omr_edge_or.sv
${OMR_ROOT}/rtl/matrix/omr_hit_or.sv
${OMR_ROOT}/rtl/matrix/omr_matrix.sv

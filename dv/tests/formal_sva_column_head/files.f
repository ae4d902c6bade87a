${OMR_ROOT}/rtl/matrix/omr_column_head.sv
${OMR_ROOT}/formal/column_drain/omr_column_head_harness.sv
${OMR_ROOT}/dv/tests/formal_sva_column_head/tb_formal_sva_column_head.sv

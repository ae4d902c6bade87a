${OMR_ROOT}/rtl/matrix/omr_column_stage.sv
${OMR_ROOT}/formal/column_drain/omr_column_drain_harness.sv
${OMR_ROOT}/dv/tests/formal_sva_column_drain/tb_formal_sva_column_drain.sv

${OMR_ROOT}/rtl/periph/omr_tag_pool.sv
${OMR_ROOT}/formal/tag_pool/omr_tag_pool_harness.sv
${OMR_ROOT}/dv/tests/formal_sva_tag_pool/tb_formal_sva_tag_pool.sv

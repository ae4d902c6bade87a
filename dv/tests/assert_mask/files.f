${OMR_ROOT}/dv/tests/assert_mask/omr_mask_probe.sv
${OMR_ROOT}/dv/tests/assert_mask/tb_assert_mask.sv

${OMR_ROOT}/dv/tests/wrappers/tb_wrappers.sv

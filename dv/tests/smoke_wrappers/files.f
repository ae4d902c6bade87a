${OMR_ROOT}/dv/tests/smoke_wrappers/tb_smoke_wrappers.sv

-f ${OMR_ROOT}/dv/tests/formatter/bench.f
${OMR_ROOT}/dv/tests/formatter_share/tb_formatter_share.sv

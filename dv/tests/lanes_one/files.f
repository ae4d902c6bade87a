-f ${OMR_ROOT}/dv/tests/formatter/bench.f
${OMR_ROOT}/dv/tests/lanes_one/tb_lanes_one.sv

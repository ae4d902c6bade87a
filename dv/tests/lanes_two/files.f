-f ${OMR_ROOT}/dv/tests/formatter/bench.f
${OMR_ROOT}/dv/tests/lanes_two/tb_lanes_two.sv

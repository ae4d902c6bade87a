-f ${OMR_ROOT}/dv/tests/formatter/bench.f
${OMR_ROOT}/dv/tests/lanes_change/tb_lanes_change.sv

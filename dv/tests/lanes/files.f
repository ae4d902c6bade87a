-f ${OMR_ROOT}/dv/tests/formatter/bench.f
${OMR_ROOT}/dv/tests/lanes/tb_lanes.sv

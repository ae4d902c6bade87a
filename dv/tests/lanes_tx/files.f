${OMR_ROOT}/rtl/periph/omr_lane_tx.sv
${OMR_ROOT}/dv/tests/formatter/fmt_tb_pkg.sv
${OMR_ROOT}/dv/tests/lanes_tx/tb_lanes_tx.sv

-f ${OMR_ROOT}/rtl/omr_top.f
${OMR_ROOT}/dv/tests/formatter/fmt_tb_pkg.sv
${OMR_ROOT}/dv/tests/lanes/lane_rx_pkg.sv
${OMR_ROOT}/dv/perf/omr_perf_pkg.sv
${OMR_ROOT}/dv/perf/omr_perf_link_pkg.sv
${OMR_ROOT}/dv/perf/tb_perf_top.sv

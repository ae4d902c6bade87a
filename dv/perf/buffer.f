${OMR_ROOT}/rtl/pkg/omr_pkg.sv
${OMR_ROOT}/dv/perf/omr_perf_pkg.sv
${OMR_ROOT}/dv/perf/tb_perf_buffer.sv

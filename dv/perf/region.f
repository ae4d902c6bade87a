+incdir+${OMR_ROOT}/rtl/include
${OMR_ROOT}/rtl/pkg/omr_assert_pkg.sv
${OMR_ROOT}/rtl/pkg/omr_pkg.sv
${OMR_ROOT}/rtl/wrap/omr_pixel_sampler.sv
${OMR_ROOT}/rtl/matrix/omr_pixel_region.sv
${OMR_ROOT}/dv/perf/omr_perf_pkg.sv
${OMR_ROOT}/dv/perf/tb_perf_region.sv

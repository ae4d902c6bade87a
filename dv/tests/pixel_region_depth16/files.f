${OMR_ROOT}/dv/tests/pixel_region/pixel_region_model_pkg.sv
${OMR_ROOT}/dv/tests/pixel_region/tb_pixel_region.sv

+incdir+${OMR_ROOT}/dv/top
${OMR_ROOT}/dv/top/omr_tb_pkg.sv
${OMR_ROOT}/dv/tests/top_burst/tb_top_burst.sv

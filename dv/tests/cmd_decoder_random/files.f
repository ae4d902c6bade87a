${OMR_ROOT}/rtl/periph/omr_cmd_decoder.sv
${OMR_ROOT}/dv/tests/cmd_decoder/cmd_tb_pkg.sv
${OMR_ROOT}/dv/tests/cmd_decoder/cmd_decoder_bench.sv
${OMR_ROOT}/dv/tests/cmd_decoder_random/tb_cmd_decoder_random.sv

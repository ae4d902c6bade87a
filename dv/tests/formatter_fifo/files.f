${OMR_ROOT}/rtl/periph/omr_block_fifo.sv
${OMR_ROOT}/dv/bind/omr_block_fifo_timing_bind.sv
${OMR_ROOT}/dv/tests/formatter/fmt_tb_pkg.sv
${OMR_ROOT}/dv/tests/formatter_fifo/tb_formatter_fifo.sv

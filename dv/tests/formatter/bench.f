${OMR_ROOT}/rtl/periph/omr_record_coder.sv
${OMR_ROOT}/rtl/periph/omr_bit_packer.sv
${OMR_ROOT}/rtl/periph/omr_formatter.sv
${OMR_ROOT}/rtl/periph/omr_block_fifo.sv
${OMR_ROOT}/rtl/periph/omr_lane_tx.sv
${OMR_ROOT}/rtl/periph/omr_lanes.sv
${OMR_ROOT}/dv/bind/omr_formatter_timing_bind.sv
${OMR_ROOT}/dv/bind/omr_block_fifo_timing_bind.sv
${OMR_ROOT}/dv/tests/formatter/fmt_tb_pkg.sv
${OMR_ROOT}/dv/tests/lanes/lane_rx_pkg.sv
${OMR_ROOT}/dv/tests/formatter/fmt_bench.sv

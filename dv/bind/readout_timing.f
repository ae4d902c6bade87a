${OMR_ROOT}/dv/bind/omr_builder_timing_bind.sv
${OMR_ROOT}/dv/bind/omr_formatter_timing_bind.sv
${OMR_ROOT}/dv/bind/omr_block_fifo_timing_bind.sv
${OMR_ROOT}/dv/bind/omr_readout_timing_bind.sv
${OMR_ROOT}/dv/bind/omr_eoc_fifo_timing_bind.sv
${OMR_ROOT}/dv/bind/omr_merge_node_timing_bind.sv
${OMR_ROOT}/dv/bind/omr_column_timing_bind.sv

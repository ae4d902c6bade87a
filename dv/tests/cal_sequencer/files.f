${OMR_ROOT}/rtl/periph/omr_cal_sequencer.sv
${OMR_ROOT}/dv/tests/cal_sequencer/tb_cal_sequencer.sv

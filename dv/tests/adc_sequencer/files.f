${OMR_ROOT}/rtl/periph/omr_adc_sequencer.sv
${OMR_ROOT}/dv/tests/adc_sequencer/tb_adc_sequencer.sv

+incdir+${OMR_ROOT}/dv/tests/global_regs
${OMR_ROOT}/rtl/periph/omr_global_regs.sv
${OMR_ROOT}/dv/tests/global_regs/omr_regs_model_pkg.sv
${OMR_ROOT}/dv/tests/global_regs/tb_global_regs.sv
${OMR_ROOT}/dv/tests/global_regs_small/tb_global_regs_small.sv

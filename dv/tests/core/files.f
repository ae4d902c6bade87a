+incdir+${OMR_ROOT}/dv/tests/column
-f ${OMR_ROOT}/dv/tests/core/core.f
${OMR_ROOT}/dv/tests/core/tb_core.sv

+incdir+${OMR_ROOT}/dv/tests/column
${OMR_ROOT}/dv/tests/matrix/tb_matrix.sv

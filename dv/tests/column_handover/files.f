-f ${OMR_ROOT}/dv/tests/column/files.f

-f ${OMR_ROOT}/dv/tests/matrix/files.f

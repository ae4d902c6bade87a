-f ${OMR_ROOT}/dv/tests/matrix/rtl.f

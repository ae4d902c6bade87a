-f ${OMR_ROOT}/dv/tests/trigger_manager/files.f

+define+FV_RFC_UT_SENSOR
-f dv/unit/refc/fv_rfc_common.f

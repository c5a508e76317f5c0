-f dv/unit/refc/fv_rfc_common.f

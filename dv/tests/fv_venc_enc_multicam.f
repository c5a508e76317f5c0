-f rtl/fv_venc_multicam.f
+define+FV_CFG_MULTICAM
-f dv/tests/fv_venc_enc_test.f

-f rtl/fv_venc_sensor.f
+define+FV_CFG_SENSOR
-f dv/tests/fv_venc_enc_test.f

+incdir+rtl/include
dv/tests/tb_fv_venc_if.sv
dv/tests/fv_venc_reset_test.sv
dv/tests/tb_fv_venc_reset.sv

+incdir+rtl/include
dv/assert/top/fv_chk_log_pkg.sv
dv/assert/axi/fv_axi_protocol_chk.sv
dv/assert/apb/fv_apb_protocol_chk.sv
dv/assert/top/fv_venc_bind.sv
dv/tests/tb_fv_venc_if.sv
dv/tests/fv_venc_reset_test.sv
dv/tests/tb_fv_venc_reset.sv

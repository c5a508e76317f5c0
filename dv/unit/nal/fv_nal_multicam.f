// NAL packer unit test at the multicam parameters: fv_nal (rtl/ec/nal.f) with fv_nal_chk and the
// common-cell checkers bound, the testbench classes and the model glue.
+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/nal
-f rtl/ec/nal.f
dv/assert/common/fv_fifo_sync_chk.sv
dv/assert/common/fv_fifo_async_chk.sv
dv/assert/common/fv_sync_handshake_chk.sv
dv/assert/common/fv_skid_chk.sv
dv/assert/common/fv_credit_chk.sv
dv/assert/common/fv_arb_rr_chk.sv
dv/assert/common/fv_ram_sp_chk.sv
dv/assert/common/fv_ram_1r1w_chk.sv
dv/assert/common/fv_common_bind.sv
dv/assert/ec/fv_nal_chk.sv
dv/assert/ec/fv_nal_bind.sv
dv/unit/common/fv_ut_pkg.sv
dv/unit/nal/fv_nal_ut_defs_pkg.sv
dv/unit/nal/fv_nal_ut_pkg.sv
dv/unit/nal/fv_nal_if.sv
dv/unit/nal/fv_nal_tb.sv
dv/unit/nal/fv_nal_ut_dpi.cpp

+define+FV_CFG_SENSOR
+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/dbf
-f rtl/dbf/dbf.f
dv/assert/common/fv_fifo_sync_chk.sv
dv/assert/common/fv_fifo_async_chk.sv
dv/assert/common/fv_sync_handshake_chk.sv
dv/assert/common/fv_skid_chk.sv
dv/assert/common/fv_credit_chk.sv
dv/assert/common/fv_arb_rr_chk.sv
dv/assert/common/fv_ram_sp_chk.sv
dv/assert/common/fv_ram_1r1w_chk.sv
dv/assert/common/fv_common_bind.sv
dv/assert/dbf/fv_dbf_chk.sv
dv/assert/dbf/fv_dbf_bind.sv
dv/unit/common/fv_ut_pkg.sv
dv/unit/dbf/fv_dbf_defs_pkg.sv
dv/unit/dbf/fv_dbf_ut_pkg.sv
dv/unit/dbf/fv_dbf_if.sv
dv/unit/dbf/fv_dbf_tb.sv
dv/unit/dbf/fv_dbf_ut_dpi.cpp

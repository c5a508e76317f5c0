+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/refc
-f rtl/refc/refc.f
dv/assert/common/fv_fifo_sync_chk.sv
dv/assert/common/fv_fifo_async_chk.sv
dv/assert/common/fv_sync_handshake_chk.sv
dv/assert/common/fv_skid_chk.sv
dv/assert/common/fv_credit_chk.sv
dv/assert/common/fv_arb_rr_chk.sv
dv/assert/common/fv_ram_sp_chk.sv
dv/assert/common/fv_ram_1r1w_chk.sv
dv/assert/common/fv_common_bind.sv
dv/assert/refc/fv_rfc_chk.sv
dv/assert/refc/fv_rfc_bind.sv
dv/unit/common/fv_ut_pkg.sv
dv/unit/refc/fv_rfc_if.sv
dv/unit/refc/fv_rfc_ut_pkg.sv
dv/unit/refc/fv_rfc_tb.sv

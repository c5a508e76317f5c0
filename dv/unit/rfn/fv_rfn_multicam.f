+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/rfn
-f rtl/fme/rfn.f
dv/assert/common/fv_fifo_sync_chk.sv
dv/assert/common/fv_fifo_async_chk.sv
dv/assert/common/fv_sync_handshake_chk.sv
dv/assert/common/fv_skid_chk.sv
dv/assert/common/fv_credit_chk.sv
dv/assert/common/fv_arb_rr_chk.sv
dv/assert/common/fv_ram_sp_chk.sv
dv/assert/common/fv_ram_1r1w_chk.sv
dv/assert/common/fv_common_bind.sv
dv/assert/fme/fv_rfn_chk.sv
dv/assert/fme/fv_rfn_bind.sv
dv/unit/common/fv_ut_pkg.sv
dv/unit/rfn/fv_rfn_ut_defs_pkg.sv
dv/unit/rfn/fv_rfn_ut_pkg.sv
dv/unit/rfn/fv_rfn_if.sv
dv/unit/rfn/fv_rfn_tb.sv
dv/unit/rfn/fv_rfn_ut_dpi.cpp

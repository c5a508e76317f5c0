+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/fme
-f rtl/fme/fme.f
dv/assert/common/fv_fifo_sync_chk.sv
dv/assert/common/fv_fifo_async_chk.sv
dv/assert/common/fv_sync_handshake_chk.sv
dv/assert/common/fv_skid_chk.sv
dv/assert/common/fv_credit_chk.sv
dv/assert/common/fv_arb_rr_chk.sv
dv/assert/common/fv_ram_sp_chk.sv
dv/assert/common/fv_ram_1r1w_chk.sv
dv/assert/common/fv_common_bind.sv
dv/assert/fme/fv_fme_chk.sv
dv/assert/fme/fv_fme_frac_chk.sv
dv/assert/fme/fv_fme_bind.sv
dv/unit/common/fv_ut_pkg.sv
dv/unit/fme/fv_fme_ut_defs_pkg.sv
dv/unit/fme/fv_fme_ut_pkg.sv
dv/unit/fme/fv_fme_if.sv
dv/unit/fme/fv_fme_tb.sv
dv/unit/fme/fv_fme_ut_dpi.cpp

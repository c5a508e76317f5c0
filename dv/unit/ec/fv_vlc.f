+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/tq
+incdir+dv/unit/ec
-f rtl/ec/ec.f
dv/assert/common/fv_fifo_sync_chk.sv
dv/assert/common/fv_fifo_async_chk.sv
dv/assert/common/fv_sync_handshake_chk.sv
dv/assert/common/fv_skid_chk.sv
dv/assert/common/fv_credit_chk.sv
dv/assert/common/fv_arb_rr_chk.sv
dv/assert/common/fv_ram_sp_chk.sv
dv/assert/common/fv_ram_1r1w_chk.sv
dv/assert/common/fv_common_bind.sv
dv/assert/ec/fv_ec_chk.sv
dv/assert/ec/fv_ec_bind.sv
dv/unit/common/fv_ut_pkg.sv
dv/unit/tq/fv_tq_mb_defs_pkg.sv
dv/unit/tq/fv_tq_ut_pkg.sv
dv/unit/tq/fv_tq_mb_if.sv
dv/unit/ec/fv_vlc_ut_pkg.sv
dv/unit/ec/fv_vlc_if.sv
dv/unit/ec/fv_vlc_tb.sv
dv/unit/tq/fv_tq_ut_dpi.cpp

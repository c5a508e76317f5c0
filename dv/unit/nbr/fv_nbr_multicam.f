// Neighbor-context unit test at the multi-camera parameters: fv_nbr (rtl/nbr/nbr.f) with
// fv_nbr_chk and the common-cell checkers bound, the testbench classes and the model glue.
+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/nbr
-f rtl/nbr/nbr.f
dv/assert/common/fv_fifo_sync_chk.sv
dv/assert/common/fv_fifo_async_chk.sv
dv/assert/common/fv_sync_handshake_chk.sv
dv/assert/common/fv_skid_chk.sv
dv/assert/common/fv_credit_chk.sv
dv/assert/common/fv_arb_rr_chk.sv
dv/assert/common/fv_ram_sp_chk.sv
dv/assert/common/fv_ram_1r1w_chk.sv
dv/assert/common/fv_common_bind.sv
dv/assert/nbr/fv_nbr_chk.sv
dv/assert/nbr/fv_nbr_bind.sv
dv/unit/common/fv_ut_pkg.sv
dv/unit/nbr/fv_nbr_ut_defs_pkg.sv
dv/unit/nbr/fv_nbr_ut_pkg.sv
dv/unit/nbr/fv_nbr_if.sv
dv/unit/nbr/fv_nbr_tb.sv
dv/unit/nbr/fv_nbr_ut_dpi.cpp

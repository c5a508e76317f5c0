+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/md
+define+FV_MD_UT_SENSOR
dv/unit/md/fv_md_ut.vlt
-f rtl/md/md.f
dv/assert/common/fv_fifo_sync_chk.sv
dv/assert/common/fv_fifo_async_chk.sv
dv/assert/common/fv_sync_handshake_chk.sv
dv/assert/common/fv_skid_chk.sv
dv/assert/common/fv_credit_chk.sv
dv/assert/common/fv_arb_rr_chk.sv
dv/assert/common/fv_ram_sp_chk.sv
dv/assert/common/fv_ram_1r1w_chk.sv
dv/assert/common/fv_common_bind.sv
dv/assert/md/fv_md_chk.sv
dv/assert/md/fv_md_l_chk.sv
dv/assert/md/fv_md_out_chk.sv
dv/assert/md/fv_md_mvp_chk.sv
dv/assert/md/fv_md_crq_chk.sv
dv/assert/md/fv_md_top_chk.sv
dv/assert/md/fv_md_bind.sv
dv/unit/common/fv_ut_pkg.sv
dv/unit/md/fv_md_ut_defs_pkg.sv
dv/unit/md/fv_md_ut_pkg.sv
dv/unit/md/fv_md_if.sv
dv/unit/md/fv_md_tb.sv
dv/unit/md/fv_md_ut_dpi.cpp

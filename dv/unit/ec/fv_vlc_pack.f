+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/ec
-f rtl/ec/ec.f
rtl/ec/fv_nal_hdr.v
rtl/ec/fv_nal_ep.v
rtl/ec/fv_nal_ring.v
dv/assert/common/fv_fifo_sync_chk.sv
dv/assert/common/fv_fifo_async_chk.sv
dv/assert/common/fv_sync_handshake_chk.sv
dv/assert/common/fv_skid_chk.sv
dv/assert/common/fv_credit_chk.sv
dv/assert/common/fv_arb_rr_chk.sv
dv/assert/common/fv_ram_sp_chk.sv
dv/assert/common/fv_ram_1r1w_chk.sv
dv/assert/common/fv_common_bind.sv
dv/unit/common/fv_ut_pkg.sv
dv/unit/ec/fv_ec_ut_pkg.sv
dv/unit/ec/fv_vlc_res_if.sv
dv/unit/ec/fv_vlc_pack_if.sv
dv/unit/ec/fv_vlc_pack_tb.sv
dv/unit/ec/fv_ec_ut_dpi.cpp

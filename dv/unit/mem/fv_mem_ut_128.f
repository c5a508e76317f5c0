+incdir+rtl/include
+incdir+dv/agents/axi
+incdir+dv/unit/mem
-f rtl/mem/mem.f
dv/assert/top/fv_chk_log_pkg.sv
dv/assert/axi/fv_axi_protocol_chk.sv
dv/assert/common/fv_arb_rr_chk.sv
dv/assert/common/fv_credit_chk.sv
dv/assert/common/fv_fifo_async_chk.sv
dv/assert/common/fv_fifo_sync_chk.sv
dv/assert/common/fv_ram_1r1w_chk.sv
dv/assert/common/fv_ram_sp_chk.sv
dv/assert/common/fv_skid_chk.sv
dv/assert/common/fv_sync_handshake_chk.sv
dv/assert/common/fv_common_bind.sv
dv/assert/mem/fv_mem_chk.sv
dv/assert/mem/fv_mem_rbuf_chk.sv
dv/assert/mem/fv_mem_rd_cli_chk.sv
dv/assert/mem/fv_mem_bucket_chk.sv
dv/assert/mem/fv_mem_bind.sv
dv/agents/axi/fv_axi_pkg.sv
dv/agents/axi/fv_axi_if.sv
dv/unit/mem/fv_mem_ut_params_pkg.sv
dv/unit/mem/fv_mem_ut_rd_if.sv
dv/unit/mem/fv_mem_ut_wr_if.sv
dv/unit/mem/fv_mem_ut_sch_if.sv
dv/unit/mem/fv_mem_ut_rst_if.sv
dv/unit/mem/fv_mem_ut_pkg.sv
dv/unit/mem/tb_fv_mem.sv

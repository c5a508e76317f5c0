+incdir+rtl/include
+incdir+dv/agents/apb
dv/agents/apb/fv_regs_pkg.sv
dv/assert/top/fv_chk_log_pkg.sv
dv/assert/axi/fv_axi_protocol_chk.sv
dv/assert/apb/fv_apb_protocol_chk.sv
dv/assert/top/fv_venc_bind.sv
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
dv/assert/sched/fv_sch_regs_chk.sv
dv/assert/sched/fv_sch_regs_bind.sv
dv/assert/sched/fv_sch_chk.sv
dv/assert/sched/fv_sch_bind.sv
dv/assert/src/fv_src_chk.sv
dv/assert/src/fv_src_bind.sv
dv/assert/rc/fv_rc_chk.sv
dv/assert/rc/fv_rc_bind.sv
dv/tests/tb_fv_venc_if.sv
dv/tests/fv_venc_top_cfg.sv
dv/tests/fv_venc_reg_model.sv
dv/tests/fv_venc_reset_test.sv
dv/tests/tb_fv_venc_reset.sv

+define+FV_TB_ENC
+incdir+rtl/include
+incdir+dv/env
+incdir+dv/agents/axi
+incdir+dv/agents/apb
dv/model/fvm_dpi_pkg.sv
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
dv/assert/refc/fv_rfc_chk.sv
dv/assert/refc/fv_rfc_bind.sv
dv/assert/ime/fv_ime_chk.sv
dv/assert/ime/fv_ime_bind.sv
dv/assert/fme/fv_rfn_chk.sv
dv/assert/fme/fv_rfn_bind.sv
dv/assert/fme/fv_fme_chk.sv
dv/assert/fme/fv_fme_frac_chk.sv
dv/assert/fme/fv_fme_bind.sv
dv/assert/md/fv_md_chk.sv
dv/assert/md/fv_md_l_chk.sv
dv/assert/md/fv_md_out_chk.sv
dv/assert/md/fv_md_mvp_chk.sv
dv/assert/md/fv_md_crq_chk.sv
dv/assert/md/fv_md_top_chk.sv
dv/assert/md/fv_md_bind.sv
dv/assert/nbr/fv_nbr_chk.sv
dv/assert/nbr/fv_nbr_bind.sv
dv/assert/tq/fv_mc_chk.sv
dv/assert/tq/fv_mc_bind.sv
dv/assert/tq/fv_tq_chk.sv
dv/assert/tq/fv_tq_bind.sv
dv/assert/dbf/fv_dbf_chk.sv
dv/assert/dbf/fv_dbf_bind.sv
dv/assert/ec/fv_ec_chk.sv
dv/assert/ec/fv_ec_bind.sv
dv/assert/ec/fv_nal_chk.sv
dv/assert/ec/fv_nal_bind.sv
dv/agents/axi/fv_axi_pkg.sv
dv/agents/apb/fv_apb_pkg.sv
dv/env/fv_env_pkg.sv
dv/agents/axi/fv_axi_if.sv
dv/agents/apb/fv_apb_if.sv
dv/tests/tb_fv_venc_top_if.sv
dv/tests/fv_venc_top_cfg.sv
dv/tests/fv_venc_reg_model.sv
dv/tests/fv_venc_top_env.sv
dv/tests/fv_venc_top_desc.sv
dv/tests/fv_venc_top_ring.sv
dv/tests/fv_venc_regs_test.sv
dv/tests/fv_venc_top_desc_test.sv
dv/tests/fv_venc_top_rst_test.sv
dv/tests/fv_venc_top_test_en_test.sv
dv/tests/fv_venc_enc_chan.sv
dv/tests/fv_venc_enc_fault_chan.sv
dv/tests/fv_venc_enc_test.sv
dv/tests/fv_venc_enc_ipp_test.sv
dv/tests/fv_venc_enc_src_test.sv
dv/tests/fv_venc_enc_crop_test.sv
dv/tests/fv_venc_enc_slice_test.sv
dv/tests/fv_venc_enc_pan_test.sv
dv/tests/fv_venc_enc_lat_test.sv
dv/tests/fv_venc_enc_axi_test.sv
dv/tests/fv_venc_enc_wrap_test.sv
dv/tests/fv_venc_enc_dbf_test.sv
dv/tests/fv_venc_enc_qp_test.sv
dv/tests/fv_venc_enc_ipb_test.sv
dv/tests/fv_venc_enc_dbf_pic_test.sv
dv/tests/fv_venc_enc_i16_test.sv
dv/tests/fv_venc_enc_perf_test.sv
dv/tests/fv_venc_enc_ring_full_test.sv
dv/tests/fv_venc_enc_bus_error_test.sv
dv/tests/fv_venc_enc_abort_test.sv
dv/tests/fv_venc_enc_abort_recw_test.sv
dv/tests/fv_venc_enc_abort_late_b_test.sv
dv/tests/fv_venc_enc_big_slice_test.sv
dv/tests/fv_venc_enc_stab_race_test.sv
dv/tests/fv_venc_enc_ref_i_test.sv
dv/tests/fv_venc_enc_rc_test.sv
dv/tests/fv_venc_enc_regul_test.sv
dv/tests/fv_venc_enc_regwin_test.sv
dv/tests/fv_venc_enc_regul_low_test.sv
dv/tests/fv_venc_enc_soft_rst_test.sv
dv/tests/fv_venc_enc_rt_start_test.sv
dv/tests/fv_venc_enc_rt_start_p_test.sv
dv/tests/fv_venc_enc_grp_first_test.sv
dv/tests/fv_venc_enc_held_abort_test.sv
dv/tests/fv_venc_enc_rt_held_ring_test.sv
dv/tests/fv_venc_enc_rt_tag_test.sv
dv/tests/fv_venc_enc_rt_tag_s16_test.sv
dv/tests/tb_fv_venc_top.sv

// fv_md_bind: binds the mode-decision checkers to every fv_md_i4loop, fv_md_out, fv_md_l,
// fv_md_mvp, fv_md_crq and fv_md instance.
bind fv_md_i4loop fv_md_chk #(
  .START_W(6 + 2 + 4)
) u_fv_md_chk (
  .clk               (clk),
  .rst_n             (rst_n),
  .md_i4_start_valid (md_i4_start_valid),
  .md_i4_start_ready (md_i4_start_ready),
  .md_i4_start_data  ({md_i4_start_qp, md_i4_start_ft, md_i4_start_avl}),
  .md_i4_ctx_valid   (md_i4_ctx_valid),
  .md_i4_st          (md_i4_st_q),
  .md_i4_lc          (md_i4_lc_q),
  .md_i4_iss         (md_i4_iss),
  .md_i4_ipos        (md_i4_ipos),
  .md_i4_src_rd_en   (md_i4_src_rd_en),
  .md_i4_blk_valid   (md_i4_blk_valid),
  .md_i4_blk_idx     (md_i4_blk_idx),
  .md_i4_blk_mode    (md_i4_blk_mode),
  .md_i4_blk_mask    (md_i4_p_mask_q[md_i4_coff]),
  .md_i4_tq_in_valid (md_i4_cv),
  .md_i4_tq_rec_valid(md_i4_rec_valid),
  .md_i4_done_valid  (md_i4_done_valid)
);

bind fv_md_out fv_md_out_chk #(
  .MDR_W(FV_MDR_W),
  .NWM_W(FV_NWM_W)
) u_fv_md_out_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .md_out_src_valid(md_out_src_valid),
  .md_out_src_ready(md_out_src_ready),
  .md_out_src_half (md_out_src_half),
  .md_out_dec_valid(md_out_dec_valid),
  .md_out_dec_ready(md_out_dec_ready),
  .md_out_dec_pred (md_out_dec_pred),
  .md_out_dec_mdr  (md_out_dec_mdr),
  .md_out_dec_nwm  (md_out_dec_nwm),
  .md_out_flb_rd_en(md_out_flb_rd_en),
  .md_out_flb_busy (md_out_flb_busy),
  .md_out_flb_rel  (md_out_flb_rel),
  .md_out_i4b_rel  (md_out_i4b_rel),
  .md_tq_wr_en     (md_tq_wr_en),
  .md_tq_wr_half   (md_tq_wr_half),
  .md_tq_wr_addr   (md_tq_wr_addr),
  .md_tq_hdr_valid (md_tq_hdr_valid),
  .md_tq_hdr_ready (md_tq_hdr_ready),
  .md_tq_hdr_data  (md_tq_hdr_data),
  .md_tq_rel       (md_tq_rel),
  .md_nbr_wm_valid (md_nbr_wm_valid),
  .md_nbr_wm_ready (md_nbr_wm_ready),
  .md_nbr_wm_data  (md_nbr_wm_data),
  .md_out_st       (md_out_st_q),
  .md_out_free     (md_out_free_q),
  .md_out_wh       (md_out_wh_q),
  .md_out_rel_d    (md_out_rel_q)
);

bind fv_md_l fv_md_l_chk #(
  .ST_W  (MD_FLS_W),
  .PUSH_W(MD_FLR_W)
) u_fv_md_l_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .md_l_st_valid    (md_l_st_valid),
  .md_l_st_ready    (md_l_st_ready),
  .md_l_st_data     (md_l_st_rec),
  .md_l_push_valid  (md_l_push_valid),
  .md_l_push_ready  (md_l_push_ready),
  .md_l_push_data   (md_l_push_rec),
  .md_l_pop         (md_l_pop),
  .md_l_rpop        (md_l_rpop),
  .md_l_sv          (md_l_sv_q),
  .md_l_sc          (md_l_sc_q),
  .md_l_lp          (md_l_lp_q),
  .md_l_ib          (md_l_ib_q),
  .md_l_hb          (md_l_hb_q),
  .md_l_sp          (md_l_sp_q),
  .md_l_bp          (md_l_bp_q),
  .md_l_dp          (md_l_dp_q),
  .md_i4_start_valid(md_i4_start_valid),
  .md_i4_start_ready(md_i4_start_ready),
  .md_i4_blk_valid  (md_i4_blk_valid),
  .md_i4_done_valid (md_i4_done_valid),
  .md_out_dec_valid (md_out_dec_valid),
  .md_out_src_valid (md_out_src_valid)
);

bind fv_md_mvp fv_md_mvp_chk #(
  .JOB_W(1 + FV_MBH_W + FV_PT_W + 4 * FV_PD_W + 8 * FV_REFIDX_W + 8 * FV_MV2_W + 1 +
         2 * FV_REFIDX_W + 8 * FV_MV2_W + 8 * FV_COST_W),
  .NMQ_W(FV_NMQ_W)
) u_fv_md_mvp_chk (
  .clk(clk),
  .rst_n(rst_n),
  .md_mvp_job_valid(md_mvp_job_valid),
  .md_mvp_job_ready(md_mvp_job_ready),
  .md_mvp_job_data({
    md_mvp_job_b8,
    md_mvp_job_mbh,
    md_mvp_job_pt,
    md_mvp_job_pd,
    md_mvp_job_ref,
    md_mvp_job_mv,
    md_mvp_job_duse,
    md_mvp_job_dref,
    md_mvp_job_dmv,
    md_mvp_job_satd_s,
    md_mvp_job_satd_d
  }),
  .md_mvp_job_b8(md_mvp_job_b8),
  .md_nbr_mq_valid(md_nbr_mq_valid),
  .md_nbr_mq_ready(md_nbr_mq_ready),
  .md_nbr_mq_data(md_nbr_mq_data),
  .md_nbr_mr_valid(md_nbr_mr_valid),
  .md_nbr_mr_ready(md_nbr_mr_ready),
  .md_mvp_res_valid(md_mvp_res_valid),
  .md_mvp_st(md_mvp_st_q),
  .md_mvp_t(md_mvp_t_q)
);

bind fv_md fv_md_top_chk #(
  .MBH_W   (FV_MBH_W),
  .NMQ_W   (FV_NMQ_W),
  .NWM_W   (FV_NWM_W),
  .BRQ_W   (FV_BRQ_W),
  .CRQ_W   (MD_CRQ_W),
  .MDR_W   (FV_MDR_W),
  .TAG_N   (FV_TAG_N),
  .TAG_W   (FV_TAG_W),
  .POS_W   (FV_POS_W),
  .TAG_LSB (FV_MBH_TAG_LSB),
  .DEPV_LSB(FV_MBH_DEPV_LSB),
  .DEP_LSB (FV_MBH_DEP_LSB)
) u_fv_md_top_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .fme_md_hdr_valid (fme_md_hdr_valid),
  .fme_md_hdr_ready (fme_md_hdr_ready),
  .fme_md_rel       (fme_md_rel),
  .nbr_sb_cf_nxt    (nbr_sb_cf_nxt),
  .md_nbr_cq_valid  (md_nbr_cq_valid),
  .md_nbr_cq_ready  (md_nbr_cq_ready),
  .md_nbr_cq_data   (md_nbr_cq_data),
  .md_nbr_cr_valid  (md_nbr_cr_valid),
  .md_nbr_cr_ready  (md_nbr_cr_ready),
  .md_nbr_cr_fin    (md_nbr_cr_data[FV_NCR_FIN_LSB]),
  .md_nbr_mq_valid  (md_nbr_mq_valid),
  .md_nbr_mq_ready  (md_nbr_mq_ready),
  .md_nbr_mq_data   (md_nbr_mq_data),
  .md_nbr_mr_ready  (md_nbr_mr_ready),
  .md_nbr_wm_valid  (md_nbr_wm_valid),
  .md_nbr_wm_ready  (md_nbr_wm_ready),
  .md_nbr_wm_data   (md_nbr_wm_data),
  .md_rfc_brd_valid (md_rfc_brd_valid),
  .md_rfc_brd_ready (md_rfc_brd_ready),
  .md_rfc_brd_data  (md_rfc_brd_data),
  .md_rfc_brd_rvalid(md_rfc_brd_rvalid),
  .md_mc_crd_valid  (md_mc_crd_valid),
  .md_mc_crd_ready  (md_mc_crd_ready),
  .md_mc_crd_data   (md_mc_crd_data),
  .md_mc_crd_rvalid (md_mc_crd_rvalid),
  .md_tq_wr_en      (md_tq_wr_en),
  .md_tq_hdr_valid  (md_tq_hdr_valid),
  .md_tq_hdr_ready  (md_tq_hdr_ready),
  .md_tq_hdr_data   (md_tq_hdr_data),
  .md_flb_free      (u_f.md_f_flb_free_q)
);

bind fv_md_crq fv_md_crq_chk #(
  .CRQ_W(CRQ_W)
) u_fv_md_crq_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .md_cq_start     (md_cq_start),
  .md_cq_idle      (md_cq_idle),
  .md_cq_done      (md_cq_done),
  .md_cq_rel       (md_cq_rel),
  .md_mc_crd_valid (md_mc_crd_valid),
  .md_mc_crd_ready (md_mc_crd_ready),
  .md_mc_crd_data  (md_mc_crd_data),
  .md_mc_crd_rvalid(md_mc_crd_rvalid),
  .md_cq_wr_valid  (md_cq_wr_valid),
  .md_cq_wr_e      (md_cq_wr_e),
  .md_cq_busy      (md_cq_busy_q),
  .md_cq_rp        (md_cq_rp_q),
  .md_cq_nreq0     (md_cq_nreq_q[0]),
  .md_cq_nreq1     (md_cq_nreq_q[1]),
  .md_cq_rows0     (md_cq_rows_q[0]),
  .md_cq_rows1     (md_cq_rows_q[1])
);

// fv_md_bind: binds the mode-decision checker to every fv_md_i4loop instance.
bind fv_md_i4loop fv_md_chk #(
  .START_W(6 + 2 + 4 + 16 * 8 + 4 * 8 + 8 + 16 * 8 + 4 * 4 + 4 * 4)
) u_fv_md_chk (
  .clk(clk),
  .rst_n(rst_n),
  .md_i4_start_valid(md_i4_start_valid),
  .md_i4_start_ready(md_i4_start_ready),
  .md_i4_start_data({
    md_i4_start_qp,
    md_i4_start_ft,
    md_i4_start_avl,
    md_i4_start_top,
    md_i4_start_trt,
    md_i4_start_tly,
    md_i4_start_lft,
    md_i4_start_i4a,
    md_i4_start_i4b
  }),
  .md_i4_st(md_i4_st_q),
  .md_i4_lc(md_i4_lc_q),
  .md_i4_iss(md_i4_iss),
  .md_i4_ipos(md_i4_ipos),
  .md_i4_src_rd_en(md_i4_src_rd_en),
  .md_i4_blk_valid(md_i4_blk_valid),
  .md_i4_blk_idx(md_i4_blk_idx),
  .md_i4_blk_mode(md_i4_blk_mode),
  .md_i4_blk_mask(md_i4_p_mask_q[md_i4_coff]),
  .md_i4_tq_in_valid(md_i4_cv),
  .md_i4_tq_rec_valid(md_i4_rec_valid),
  .md_i4_done_valid(md_i4_done_valid)
);

// fv_rc_bind: binds the rc checker to every fv_rc instance.
bind fv_rc fv_rc_chk #(
  .RCQ_W (FV_RCQ_W),
  .NUM_CH(NUM_CH),
  .CH_W  (FV_CH_W),
  .LVL_W (LVL_W),
  .K     (FV_RC_K)
) u_fv_rc_chk (
  .clk     (clk),
  .rst_n   (rst_n),
  .rq_valid(sch_rc_rq_valid),
  .rq_ready(sch_rc_rq_ready),
  .rq_data (sch_rc_rq_data),
  .qp_valid(rc_sch_qp_valid),
  .qp_ready(rc_sch_qp_ready),
  .qp_data (rc_sch_qp_data),
  .sq_wr   (sz_wr),
  .sq_wr_ch(sz_ch1),
  .sq_level(sq_level)
);

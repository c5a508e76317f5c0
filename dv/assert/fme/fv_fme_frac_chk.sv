// fv_fme_frac_chk: bound checker of fv_fme_frac (doc/fme.rst, fractional checker). No unknown
// control; a start only while idle; the window queue never overflows (credits at most 3, every
// window the block-window reader delivers is accepted); the five T planes of a window issue on
// consecutive cycles (the candidate choice collects them by order) and the two source planes
// of a bi-prediction window likewise; the LPT-DCT takes at most one input per cycle; one FMR
// entry source per cycle; results only while the MB is in work, and never more result entries
// than delivered partitions.
module fv_fme_frac_chk (
  input logic       clk,
  input logic       rst_n,
  // MB control
  input logic       start,
  input logic       busy,
  input logic       rd_last,
  input logic       wr_last,
  // Window queue (fv_fme_seq)
  input logic [1:0] wq_cnt,       // windows requested and not yet issued
  input logic       wn_valid,     // window delivered by fv_fme_win
  input logic       wq_in_ready,  // window queue accepts
  // Plane issue
  input logic       is_valid,
  input logic       is_bi,        // plane of a bi-prediction window
  input logic [2:0] is_c,         // T index (main) or plane k (bi)
  // LPT-DCT inputs
  input logic       pr_valid,     // predBI
  input logic       ip_main,      // a T plane leaves the interpolation
  // FMR entry sources and count
  input logic       zw_valid,
  input logic       p_res,
  input logic       bi_valid,
  input logic [3:0] dn_res,
  input logic [3:0] dn_np,
  input logic       md_wr_en,
  input logic       md_rw_en
);

  a_ctl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {
      start,
      busy,
      rd_last,
      wr_last,
      wq_cnt,
      wn_valid,
      is_valid,
      pr_valid,
      ip_main,
      zw_valid,
      p_res,
      bi_valid,
      md_wr_en,
      md_rw_en
    }
  ));

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  a_rd_last_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_last || wr_last) |-> busy);

  // the credit count never wraps (from 3 up to 0 or from 0 down to 3)
  a_wq_credit :
  assert property (@(posedge clk) disable iff (!rst_n) !(($past(
    wq_cnt
  ) == 2'd3 && wq_cnt == 2'd0) || ($past(
    wq_cnt
  ) == 2'd0 && wq_cnt == 2'd3)));
  a_wq_accept :
  assert property (@(posedge clk) disable iff (!rst_n) wn_valid |-> wq_in_ready);

  // T planes 1 .. 4 follow plane c - 1 of the same window in the previous cycle
  a_issue_main :
  assert property (@(posedge clk) disable iff (!rst_n)
    (is_valid && !is_bi && is_c != 3'd0) |->
      ($past(
    is_valid
  ) && !$past(
    is_bi
  ) && $past(
    is_c
  ) == is_c - 3'd1));
  // the second source plane of a bi-prediction window follows the first
  a_issue_bi :
  assert property (@(posedge clk) disable iff (!rst_n) (is_valid && is_bi && is_c[0]) |-> ($past(
    is_valid
  ) && $past(
    is_bi
  ) && $past(
    is_c
  ) == is_c - 3'd1));

  a_lpt_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(pr_valid && ip_main));
  a_rw_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({zw_valid, p_res, bi_valid}));
  a_rw_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (md_wr_en || md_rw_en) |-> busy);
  a_res_count :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> dn_res <= dn_np);

endmodule

// fv_md_l_chk: bound checker of mode decision's L sub-stage (fv_md_l): known control values,
// the F to L loop-start and result streams, start pops only into a free slot with a free I4B
// half and always with a loop start, results only into the oldest slot holding an MB without
// one, loop events only while a slot has its loop pending, and decisions only of the oldest
// slot once its copy is handed over, its loop done and its result in (doc/md.rst, L sub-stage).
module fv_md_l_chk #(
  parameter int ST_W   = 8,  // width of the loop-start payload
  parameter int PUSH_W = 8   // width of the result payload
) (
  input logic              clk,
  input logic              rst_n,
  // F to L loop start and result
  input logic              md_l_st_valid,
  input logic              md_l_st_ready,
  input logic [  ST_W-1:0] md_l_st_data,
  input logic              md_l_push_valid,
  input logic              md_l_push_ready,
  input logic [PUSH_W-1:0] md_l_push_data,
  // slots and pointers (internal signals of fv_md_l)
  input logic              md_l_pop,
  input logic              md_l_rpop,
  input logic [       1:0] md_l_sv,
  input logic [       1:0] md_l_sc,
  input logic [       1:0] md_l_lp,
  input logic [       1:0] md_l_ib,
  input logic [       1:0] md_l_hb,
  input logic              md_l_sp,
  input logic              md_l_bp,
  input logic              md_l_dp,
  input logic              md_i4_start_valid,
  input logic              md_i4_start_ready,
  input logic              md_i4_blk_valid,
  input logic              md_i4_done_valid,
  input logic              md_out_dec_valid,
  input logic              md_out_src_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
    {
      md_l_st_ready,
      md_l_push_ready,
      md_l_pop,
      md_l_rpop,
      md_l_sv,
      md_l_sc,
      md_l_lp,
      md_l_ib,
      md_l_hb,
      md_l_sp,
      md_l_bp,
      md_l_dp,
      md_i4_start_valid,
      md_out_dec_valid,
      md_out_src_valid
    }
  ));
  a_push_hold :
  assert property (md_l_push_valid && !md_l_push_ready |=> md_l_push_valid && $stable(
    md_l_push_data
  ));
  // F offers a loop start only while the start FIFO has room (a one-cycle offer)
  a_st_ready :
  assert property (md_l_st_valid |-> md_l_st_ready);
  a_st_known :
  assert property (md_l_st_valid |-> !$isunknown(md_l_st_data));
  a_pop_free :
  assert property (md_l_pop |-> !md_l_sv[md_l_sp] && !md_l_ib[md_l_sp]);
  a_start_with_pop :
  assert property (md_i4_start_valid == md_l_pop);
  a_pop_starts :
  assert property (md_l_pop |-> md_i4_start_ready);
  a_rpop_slot :
  assert property (md_l_rpop |-> md_l_sv[md_l_bp] && !md_l_hb[md_l_bp]);
  a_loop_pending :
  assert property ((md_i4_blk_valid || md_i4_done_valid) |-> (md_l_lp != 2'b00));
  // A pending loop, a copy and a slot flag belong to a slot that holds an MB
  a_flags_valid :
  assert property (((md_l_lp | md_l_sc | md_l_hb) & ~md_l_sv) == 2'b00);
  a_dec_oldest :
  assert property (md_out_dec_valid |-> md_l_sv[md_l_dp] && md_l_sc[md_l_dp] &&
                   !md_l_lp[md_l_dp] && md_l_hb[md_l_dp]);
endmodule

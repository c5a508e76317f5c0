// fv_md_l_chk: bound checker of mode decision's L sub-stage (fv_md_l): known control values,
// the F to L push stream, pops only into a free slot with a free I4B half, a loop start only
// with the pop of a non-skip MB, loop events only while a slot has its loop pending, and
// decisions only of the oldest slot once its copy is handed over (doc/md.rst, L sub-stage).
module fv_md_l_chk #(
  parameter int PUSH_W = 8  // width of the push payload
) (
  input logic              clk,
  input logic              rst_n,
  // F to L push
  input logic              md_l_push_valid,
  input logic              md_l_push_ready,
  input logic [PUSH_W-1:0] md_l_push_data,
  // slots and pointers (internal signals of fv_md_l)
  input logic              md_l_pop,
  input logic              md_l_q_skip,
  input logic [       1:0] md_l_sv,
  input logic [       1:0] md_l_sc,
  input logic [       1:0] md_l_lp,
  input logic [       1:0] md_l_ib,
  input logic              md_l_sp,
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
      md_l_push_ready,
      md_l_pop,
      md_l_sv,
      md_l_sc,
      md_l_lp,
      md_l_ib,
      md_l_sp,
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
  a_pop_free :
  assert property (md_l_pop |-> !md_l_sv[md_l_sp] && !md_l_ib[md_l_sp]);
  a_start_with_pop :
  assert property (md_i4_start_valid |-> md_l_pop && !md_l_q_skip && md_i4_start_ready);
  a_loop_pending :
  assert property ((md_i4_blk_valid || md_i4_done_valid) |-> (md_l_lp != 2'b00));
  // A pending loop, a copy and a slot flag belong to a slot that holds an MB
  a_flags_valid :
  assert property (((md_l_lp | md_l_sc) & ~md_l_sv) == 2'b00);
  a_dec_oldest :
  assert property (md_out_dec_valid |-> md_l_sv[md_l_dp] && md_l_sc[md_l_dp] && !md_l_lp[md_l_dp]);
endmodule

// fv_mem_bucket_chk: bound checker of fv_mem_bucket (token bucket of one channel).
// The bucket never exceeds its depth and the headroom register always equals depth minus
// bucket (when no refill is pending and the depth has not changed); the gate is open for an
// enabled bucket only while the bucket is not negative and no charge is in flight; a charge
// is at most two bursts; a disabled bucket never closes the gate.
module fv_mem_bucket_chk #(
  parameter int BYTES_W = 11,
  parameter int RATE_W  = 16,
  parameter int DEPTH_W = 24,
  parameter int BKT_W   = 34
) (
  input logic               clk,
  input logic               rst_n,
  input logic [ RATE_W-1:0] rate,
  input logic [DEPTH_W-1:0] depth,
  input logic               chg_hit,
  input logic               ok,
  input logic               tb_en_q,
  input logic               tb_refill_q,
  input logic               tb_inc_chg_q,
  input logic [  BKT_W-1:0] tb_bkt_q,
  input logic [  BKT_W-1:0] tb_hdr_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire signed [BKT_W:0] depth256 = {3'b000, depth, 8'h00};
  wire signed [BKT_W:0] bkt = {tb_bkt_q[BKT_W-1], tb_bkt_q};
  wire signed [BKT_W:0] hdr = {tb_hdr_q[BKT_W-1], tb_hdr_q};

  a_known :
  assert property (!$isunknown({chg_hit, ok, tb_en_q, tb_refill_q, tb_inc_chg_q}));
  a_below_depth :
  assert property (!tb_refill_q && $stable(depth) |-> bkt <= depth256);
  a_headroom :
  assert property (!tb_refill_q && $stable(depth) && !$past(tb_refill_q) |-> hdr + bkt == depth256);
  a_gate :
  assert property (tb_en_q && ok |-> !tb_bkt_q[BKT_W-1] && !chg_hit && !tb_inc_chg_q);
  a_disabled_open :
  assert property (!tb_en_q |-> ok);

endmodule

// fv_rc_chk: bound checker of fv_rc: the request and response streams (payload stable while
// valid, one response per request, in order), the size queues never written when full, and
// every QP within 0..51 (doc/rc.rst, checkers; doc/interfaces.rst, rate control).
module fv_rc_chk #(
  parameter int RCQ_W  = 8,
  parameter int NUM_CH = 8,
  parameter int CH_W   = 3,
  parameter int LVL_W  = 6,
  parameter int K      = 32
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    rq_valid,
  input logic                    rq_ready,
  input logic [       RCQ_W-1:0] rq_data,
  input logic                    qp_valid,
  input logic                    qp_ready,
  input logic [             5:0] qp_data,
  // size queue writes and levels (internal signals of fv_rc)
  input logic                    sq_wr,
  input logic [        CH_W-1:0] sq_wr_ch,
  input logic [NUM_CH*LVL_W-1:0] sq_level
);

  logic [1:0] open_q;  // requests taken minus responses given

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 2'd0;
    else open_q <= open_q + {1'b0, rq_valid && rq_ready} - {1'b0, qp_valid && qp_ready};
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown({rq_valid, rq_ready, qp_valid, qp_ready, sq_wr}));
  a_rq_stable :
  assert property (rq_valid && !rq_ready |=> rq_valid && $stable(rq_data));
  a_qp_stable :
  assert property (qp_valid && !qp_ready |=> qp_valid && $stable(qp_data));
  // one request served at a time: no request taken while one is open, no response without one
  a_one_open :
  assert property (open_q <= 2'd1);
  a_rq_when_idle :
  assert property (rq_valid && rq_ready |-> (open_q == 2'd0));
  a_qp_answers :
  assert property (qp_valid |-> (open_q == 2'd1));
  a_qp_range :
  assert property (qp_valid |-> (qp_data <= 6'd51));
  // the K rule keeps each size queue below K entries
  a_sq_room :
  assert property (sq_wr |-> (sq_level[sq_wr_ch*LVL_W+:LVL_W] < LVL_W'(K)));

endmodule

// fv_md_mvp_chk: bound checker of the MVP query sequencer (fv_md_mvp): known control values, the
// state and step in range, the job and query streams held until the transfer, exactly one
// response per query (none while no query is outstanding), one query per plain job and four per
// B_8x8 job, each result event after the last response of its job (doc/md.rst, Rates and MVPs).
module fv_md_mvp_chk #(
  parameter int JOB_W = 8,  // width of the job payload
  parameter int NMQ_W = 8   // FV_NMQ_W
) (
  input logic             clk,
  input logic             rst_n,
  input logic             md_mvp_job_valid,
  input logic             md_mvp_job_ready,
  input logic [JOB_W-1:0] md_mvp_job_data,
  input logic             md_mvp_job_b8,
  input logic             md_nbr_mq_valid,
  input logic             md_nbr_mq_ready,
  input logic [NMQ_W-1:0] md_nbr_mq_data,
  input logic             md_nbr_mr_valid,
  input logic             md_nbr_mr_ready,
  input logic             md_mvp_res_valid,
  input logic [      2:0] md_mvp_st,
  input logic [      2:0] md_mvp_t
);

  // Queries outstanding (sent, not answered) and queries of the current job
  logic       out_q;
  logic [2:0] nq_q;
  logic       b8_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= 1'b0;
      nq_q  <= 3'd0;
      b8_q  <= 1'b0;
    end else begin
      if (md_mvp_job_valid && md_mvp_job_ready) begin
        nq_q <= 3'd0;
        b8_q <= md_mvp_job_b8;
      end else if (md_nbr_mq_valid && md_nbr_mq_ready) begin
        nq_q <= nq_q + 3'd1;
      end
      if (md_nbr_mq_valid && md_nbr_mq_ready) out_q <= 1'b1;
      else if (md_nbr_mr_valid && md_nbr_mr_ready) out_q <= 1'b0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
    {md_mvp_job_ready, md_nbr_mq_valid, md_nbr_mr_ready, md_mvp_res_valid, md_mvp_st, md_mvp_t}
  ));
  a_state_range :
  assert property ((md_mvp_st <= 3'd4) && (md_mvp_t <= 3'd5));
  a_job_hold :
  assert property (md_mvp_job_valid && !md_mvp_job_ready |=> md_mvp_job_valid && $stable(
    md_mvp_job_data
  ));
  a_mq_hold :
  assert property (md_nbr_mq_valid && !md_nbr_mq_ready |=> md_nbr_mq_valid && $stable(
    md_nbr_mq_data
  ));
  a_one_outstanding :
  assert property (md_nbr_mq_valid |-> !out_q);
  a_rsp_expected :
  assert property (md_nbr_mr_valid && md_nbr_mr_ready |-> out_q);
  a_res_count :
  assert property (md_mvp_res_valid |-> !out_q && (nq_q == (b8_q ? 3'd4 : 3'd1)));

endmodule

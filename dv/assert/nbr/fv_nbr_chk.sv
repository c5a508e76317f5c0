// fv_nbr_chk: bound checker of fv_nbr (doc/nbr.rst, checkers; doc/interfaces.rst, neighbor
// context interface, neighbor scoreboard, memory-port client interface, frame done).
// Checks: known control values; valid and data held until the transfer on every stream;
// one response per query, in order, within the response credits; FIN = 1 on context
// responses; context and total_coeff queries only after the coding-final wait; a one-hot
// grant and no storage read while a write-back owns it; the ME-final FIFO head equal to the
// coding-final write-back; the colocated head equal to the context query that pops it;
// write beats only after their request, exactly LEN + 1 per burst; no write response or read
// beat without an outstanding request; done events only for a tag without outstanding
// writes; the scoreboard counters rising or returning to 0.
module fv_nbr_chk #(
  parameter int TAG_N     = 4,
  parameter int TAG_W     = 2,
  parameter int POS_W     = 16,
  parameter int MBH_W     = 100,
  parameter int MBH_TAG   = 0,    // FV_MBH_TAG_LSB
  parameter int MBH_FT    = 5,    // FV_MBH_FT_LSB
  parameter int MBH_POS   = 23,   // FV_MBH_POS_LSB
  parameter int MBH_DEPV  = 39,   // FV_MBH_DEPV_LSB
  parameter int MBH_DEP   = 40,   // FV_MBH_DEP_LSB
  parameter int FT_B      = 2,    // FV_FTYPE_B
  parameter int NPR_W     = 57,
  parameter int NCR_W     = 857,
  parameter int NMQ_W     = 400,
  parameter int NMR_W     = 224,
  parameter int NNR_W     = 80,
  parameter int NWM_W     = 400,
  parameter int NWC_W     = 700,
  parameter int MRQ_W     = 56,
  parameter int MRQ_LEN   = 40,   // FV_MRQ_LEN_LSB
  parameter int LEN_W     = 5,
  parameter int DATA_W    = 128,
  parameter int MOT_W     = 60,
  parameter int CNT_W     = 4,
  parameter int REC_BEATS = 1     // beats per colocated record
) (
  input logic                       clk,
  input logic                       rst_n,
  // MB commands
  input logic                       mbc_valid,
  input logic                       mbc_ready,
  input logic [          MBH_W-1:0] mbc_data,
  // queries and responses
  input logic                       pq_valid,
  input logic                       pq_ready,
  input logic [          MBH_W-1:0] pq_data,
  input logic                       pr_valid,
  input logic                       pr_ready,
  input logic [          NPR_W-1:0] pr_data,
  input logic                       cq_valid,
  input logic                       cq_ready,
  input logic [          MBH_W-1:0] cq_data,
  input logic                       cr_valid,
  input logic                       cr_ready,
  input logic [          NCR_W-1:0] cr_data,
  input logic                       mq_valid,
  input logic                       mq_ready,
  input logic [          NMQ_W-1:0] mq_data,
  input logic                       mr_valid,
  input logic                       mr_ready,
  input logic [          NMR_W-1:0] mr_data,
  input logic                       nq_valid,
  input logic                       nq_ready,
  input logic [          MBH_W-1:0] nq_data,
  input logic                       nr_valid,
  input logic                       nr_ready,
  input logic [          NNR_W-1:0] nr_data,
  // write-backs
  input logic                       wm_valid,
  input logic                       wm_ready,
  input logic [          NWM_W-1:0] wm_data,
  input logic                       wc_valid,
  input logic                       wc_ready,
  input logic [          NWC_W-1:0] wc_data,
  // scoreboard and events
  input logic [TAG_N*(POS_W+1)-1:0] sb_me,
  input logic [TAG_N*(POS_W+1)-1:0] sb_cf,
  input logic                       mot_valid,
  input logic [          MOT_W-1:0] mot_data,
  input logic                       done_valid,
  input logic [          TAG_W-1:0] done_tag,
  // client colr
  input logic                       ar_valid,
  input logic                       ar_ready,
  input logic [          MRQ_W-1:0] ar_data,
  input logic                       r_valid,
  input logic                       r_ready,
  input logic                       r_last,
  // client colw
  input logic                       aw_valid,
  input logic                       aw_ready,
  input logic [          MRQ_W-1:0] aw_data,
  input logic                       w_valid,
  input logic                       w_ready,
  input logic [         DATA_W-1:0] w_data,
  input logic                       w_last,
  input logic                       b_valid,
  // internal signals of fv_nbr
  input logic [                3:0] qry_gnt,
  input logic                       str_busy,
  input logic                       str_rd_en,
  input logic                       mfo_valid,
  input logic [          TAG_W-1:0] mfo_tag,
  input logic [          POS_W-1:0] mfo_pos,
  input logic                       col_head_ok,
  input logic                       col_pop,
  input logic [          TAG_W-1:0] col_head_tag,
  input logic [          POS_W-1:0] col_head_pos,
  input logic [    TAG_N*CNT_W-1:0] cw_out_cnt
);

  localparam logic [3:0] LAST_BEAT = 4'(unsigned'(REC_BEATS - 1));  // beat index of w_last
  localparam logic [LEN_W-1:0] LEN_EXP = LEN_W'(unsigned'(REC_BEATS - 1));  // burst LEN

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------- known control values
  a_known :
  assert property (!$isunknown(
    {
      mbc_valid,
      mbc_ready,
      pq_valid,
      pq_ready,
      pr_valid,
      pr_ready,
      cq_valid,
      cq_ready,
      cr_valid,
      cr_ready,
      mq_valid,
      mq_ready,
      mr_valid,
      mr_ready,
      nq_valid,
      nq_ready,
      nr_valid,
      nr_ready,
      wm_valid,
      wm_ready,
      wc_valid,
      wc_ready,
      mot_valid,
      done_valid,
      ar_valid,
      ar_ready,
      r_valid,
      r_ready,
      aw_valid,
      aw_ready,
      w_valid,
      w_ready,
      b_valid,
      qry_gnt,
      str_busy,
      str_rd_en,
      col_pop,
      sb_me,
      sb_cf
    }
  ));

  // ---------------------------------------------------------------- stream stability
  a_mbc_stable :
  assert property (mbc_valid && !mbc_ready |=> mbc_valid && $stable(mbc_data));
  a_pq_stable :
  assert property (pq_valid && !pq_ready |=> pq_valid && $stable(pq_data));
  a_cq_stable :
  assert property (cq_valid && !cq_ready |=> cq_valid && $stable(cq_data));
  a_mq_stable :
  assert property (mq_valid && !mq_ready |=> mq_valid && $stable(mq_data));
  a_nq_stable :
  assert property (nq_valid && !nq_ready |=> nq_valid && $stable(nq_data));
  a_wm_stable :
  assert property (wm_valid && !wm_ready |=> wm_valid && $stable(wm_data));
  a_wc_stable :
  assert property (wc_valid && !wc_ready |=> wc_valid && $stable(wc_data));
  a_pr_stable :
  assert property (pr_valid && !pr_ready |=> pr_valid && $stable(pr_data));
  a_cr_stable :
  assert property (cr_valid && !cr_ready |=> cr_valid && $stable(cr_data));
  a_mr_stable :
  assert property (mr_valid && !mr_ready |=> mr_valid && $stable(mr_data));
  a_nr_stable :
  assert property (nr_valid && !nr_ready |=> nr_valid && $stable(nr_data));
  a_ar_stable :
  assert property (ar_valid && !ar_ready |=> ar_valid && $stable(ar_data));
  a_aw_stable :
  assert property (aw_valid && !aw_ready |=> aw_valid && $stable(aw_data));
  a_w_stable :
  assert property (w_valid && !w_ready |=> w_valid && $stable(w_data) && $stable(w_last));

  // ---------------------------------------------------------------- one response per query
  logic [2:0] open_q [4];  // queries taken minus responses given, per kind
  logic [3:0] q_fire;
  logic [3:0] r_fire;
  assign q_fire = {
    nq_valid && nq_ready, mq_valid && mq_ready, cq_valid && cq_ready, pq_valid && pq_ready
  };
  assign r_fire = {
    nr_valid && nr_ready, mr_valid && mr_ready, cr_valid && cr_ready, pr_valid && pr_ready
  };

  logic [3:0] rsp_v;
  assign rsp_v = {nr_valid, mr_valid, cr_valid, pr_valid};

  for (genvar k = 0; k < 4; k++) begin : g_open
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) open_q[k] <= 3'd0;
      else open_q[k] <= open_q[k] + {2'b0, q_fire[k]} - {2'b0, r_fire[k]};
    end
    // at most the input register and three credits
    a_open_range :
    assert property (open_q[k] <= 3'd4);
    a_rsp_has_query :
    assert property (rsp_v[k] |-> open_q[k] != 3'd0);
  end

  a_cr_fin :
  assert property (cr_valid |-> cr_data[0]);

  // context and total_coeff queries only after the coding-final wait
  function automatic logic cf_passed(logic [MBH_W-1:0] mbh, logic [TAG_N*(POS_W+1)-1:0] sb);
    logic [TAG_W-1:0] t = mbh[MBH_TAG+:TAG_W];
    logic [  POS_W:0] cnt = sb[int'(t)*(POS_W+1)+:POS_W+1];
    return !mbh[MBH_DEPV] || (cnt > {1'b0, mbh[MBH_DEP+:POS_W]});
  endfunction

  a_cq_after_wait :
  assert property (cq_valid |-> cf_passed(cq_data, sb_cf));
  a_nq_after_wait :
  assert property (nq_valid |-> cf_passed(nq_data, sb_cf));

  // ---------------------------------------------------------------- grant and storage
  a_gnt_onehot :
  assert property ($onehot0(qry_gnt));
  a_no_read_in_wb :
  assert property (str_rd_en |-> !str_busy);

  // ME-final FIFO head is the MB of the coding-final write-back
  a_mfo_match :
  assert property (wc_valid && wc_ready |-> mfo_valid && (mfo_tag == wc_data[MBH_TAG+:TAG_W])
                   && (mfo_pos == wc_data[MBH_POS+:POS_W]));

  // colocated head is the MB of the B-frame context query that pops it
  logic [TAG_W-1:0] cq_tag_q;
  logic [POS_W-1:0] cq_pos_q;
  always_ff @(posedge clk) begin
    if (cq_valid && cq_ready) begin
      cq_tag_q <= cq_data[MBH_TAG+:TAG_W];
      cq_pos_q <= cq_data[MBH_POS+:POS_W];
    end
  end
  a_col_match :
  assert property (col_pop |-> col_head_ok && (col_head_tag == cq_tag_q) &&
                   (col_head_pos == cq_pos_q));

  // ---------------------------------------------------------------- client colr
  logic [7:0] rd_out_q;  // read requests without their last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_out_q <= 8'd0;
    else rd_out_q <= rd_out_q + {7'd0, ar_valid && ar_ready} - {7'd0, r_valid && r_last};
  end
  a_r_ready :
  assert property (r_ready);
  a_r_has_req :
  assert property (r_valid |-> rd_out_q != 8'd0);
  a_ar_len :
  assert property (ar_valid |-> ar_data[MRQ_LEN+:LEN_W] == LEN_EXP);

  // ---------------------------------------------------------------- client colw
  logic [7:0] aw_open_q;  // write requests whose beats are not all sent
  logic [7:0] b_open_q;  // write requests without a response
  logic [3:0] beat_q;  // beats sent of the current burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= 8'd0;
      b_open_q  <= 8'd0;
      beat_q    <= 4'd0;
    end else begin
      aw_open_q <= aw_open_q + {7'd0, aw_valid && aw_ready} - {7'd0, w_valid && w_ready && w_last};
      b_open_q  <= b_open_q + {7'd0, aw_valid && aw_ready} - {7'd0, b_valid};
      if (w_valid && w_ready) beat_q <= w_last ? 4'd0 : beat_q + 4'd1;
    end
  end
  a_w_after_aw :
  assert property (w_valid |-> aw_open_q != 8'd0);
  a_w_last :
  assert property (w_valid |-> (w_last == (beat_q == LAST_BEAT)));
  a_aw_len :
  assert property (aw_valid |-> aw_data[MRQ_LEN+:LEN_W] == LEN_EXP);
  a_b_has_req :
  assert property (b_valid |-> b_open_q != 8'd0);
  a_done_clean :
  assert property (done_valid |-> cw_out_cnt[int'(done_tag)*CNT_W+:CNT_W] == '0);

  // ---------------------------------------------------------------- scoreboard counters
  for (genvar t = 0; t < TAG_N; t++) begin : g_sb
    wire [POS_W:0] me = sb_me[t*(POS_W+1)+:POS_W+1];
    wire [POS_W:0] cf = sb_cf[t*(POS_W+1)+:POS_W+1];
    a_me_mono :
    assert property (##1 (me >= $past(me)) || (me == '0));
    a_cf_mono :
    assert property (##1 (cf >= $past(cf)) || (cf == '0));
  end

  // Deliberately unread by the properties: payloads checked by the unit test
  wire unused_chk = ^{mot_data, mot_valid, FT_B, mbc_data[MBH_FT+:2]};

endmodule

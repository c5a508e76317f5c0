// fv_dbf_chk: bound checker of fv_dbf: the tq to dbf handoff seen from dbf (half ownership,
// reads and releases), the RECW and DBSV memory-port client streams (request and beat
// stability, beats after their request, beat count and last flag, responses only for
// outstanding writes, read beats only for requested reads and only during a restore), the
// write requests (only while the client's tag FIFO in fv_dbf_mem has room), the write-queue
// and job-queue pushes (only with room), the filter start, the state range, the run-done
// event (only for a tag whose run end has been taken) and the boundary strength of every luma
// segment (the rule of doc/algorithms-coding.rst, Deblocking, written as a comparison of
// picture sets: pictures used and number of MVs) (doc/interfaces.rst, Stage handoff,
// Memory-port client interface, Abort, status and frame done; doc/dbf.rst). The bound on a
// client's outstanding writes is the memory port's (its response order queue), asserted by
// fv_mem_chk (doc/mem.rst), and the tag FIFO's depth, asserted here.
module fv_dbf_chk #(
  parameter int TDH_W    = 8,    // FV_TDH_W
  parameter int MRQ_W    = 8,    // FV_MRQ_W
  parameter int DATA_W   = 128,  // FV_MEM_DATA_W
  parameter int STRB_W   = 16,   // FV_MEM_STRB_W
  parameter int TAG_N    = 4,    // FV_TAG_N
  parameter int TAG_W    = 2,    // FV_TAG_W
  parameter int LEN_LSB  = 0,    // FV_MRQ_LEN_LSB
  parameter int LEN_W    = 5,    // FV_MRQ_LEN_W
  parameter int HTAG_LSB = 0,    // tag of the header: FV_TDH_MBH_LSB + FV_MBH_TAG_LSB
  parameter int HRL_BIT  = 0     // RUN_LAST of the header: FV_TDH_MBH_LSB + FV_MBH_FLG_LSB + 3
) (
  input logic              clk,
  input logic              rst_n,
  // tq to dbf handoff and the reads of the input buffer (internal signals of fv_dbf)
  input logic              tq_dbf_hdr_valid,
  input logic              tq_dbf_hdr_ready,
  input logic [ TDH_W-1:0] tq_dbf_hdr_data,
  input logic              tq_dbf_rel,
  input logic              dbf_ib_rd,
  input logic              dbf_ib_rd_half,
  input logic [       3:0] dbf_state,
  input logic              dbf_restore,       // fv_dbf state S_REST
  input logic              filt_start,
  input logic              filt_busy,
  // write and job queue pushes (internal)
  input logic              wd_push,
  input logic              wd_room,
  input logic              jb_push,
  input logic              jb_room,
  // client RECW
  input logic              recw_aw_valid,
  input logic              recw_aw_ready,
  input logic [ MRQ_W-1:0] recw_aw_data,
  input logic              recw_w_valid,
  input logic              recw_w_ready,
  input logic [DATA_W-1:0] recw_w_data,
  input logic [STRB_W-1:0] recw_w_strb,
  input logic              recw_w_last,
  input logic              recw_b_valid,
  input logic              recw_tag_room,     // fv_dbf_mem: RECW tag FIFO has room
  // client DBSV
  input logic              dbsv_ar_valid,
  input logic              dbsv_ar_ready,
  input logic [ MRQ_W-1:0] dbsv_ar_data,
  input logic              dbsv_r_valid,
  input logic              dbsv_r_ready,
  input logic              dbsv_r_last,
  input logic              dbsv_aw_valid,
  input logic              dbsv_aw_ready,
  input logic [ MRQ_W-1:0] dbsv_aw_data,
  input logic              dbsv_w_valid,
  input logic              dbsv_w_ready,
  input logic [DATA_W-1:0] dbsv_w_data,
  input logic [STRB_W-1:0] dbsv_w_strb,
  input logic              dbsv_w_last,
  input logic              dbsv_b_valid,
  input logic              dbsv_tag_room,     // fv_dbf_mem: DBSV tag FIFO has room
  // run done
  input logic              done_valid,
  input logic [ TAG_W-1:0] done_tag,
  // boundary strength of a luma step (internal signals of fv_dbf_filt and fv_dbf_bs)
  input logic              bs_step,           // a luma step stores its bS this cycle
  input logic              bs_en,
  input logic              bs_mb_edge,
  input logic              bs_sameref,
  input logic              bs_intra_p,
  input logic              bs_nz_p,
  input logic [      57:0] bs_mot_p,
  input logic              bs_intra_q,
  input logic              bs_nz_q,
  input logic [      57:0] bs_mot_q,
  input logic [       2:0] bs_val
);

  localparam int CNT_W = 8;  // writes without response: wider than any order queue's bound
  localparam int RD_CNT_W = 12;  // restore reads in flight: at most one per MB column

  // Ownership model of the input buffer: producer write half (toggles at each header
  // transfer), dbf's oldest owned half (toggles at each release), own[h]: handed over and not
  // yet released.
  logic                wh_q;
  logic                rh_q;
  logic [         1:0] own_q;
  // Write bursts: a burst is open from its request to its last beat; beats counted
  logic                rec_open_q;
  logic                sv_open_q;
  logic [   LEN_W-1:0] rec_len_q;
  logic [   LEN_W-1:0] sv_len_q;
  logic [   LEN_W-1:0] rec_beat_q;
  logic [   LEN_W-1:0] sv_beat_q;
  // Writes without response, reads without their last beat
  logic [   CNT_W-1:0] rec_out_q;
  logic [   CNT_W-1:0] sv_out_q;
  logic [RD_CNT_W-1:0] rd_out_q;
  // Tags whose run end (header with RUN_LAST) has been taken and not yet reported done
  logic [   TAG_N-1:0] armed_q;

  wire                 hdr_fire = tq_dbf_hdr_valid && tq_dbf_hdr_ready;
  wire  [   TAG_W-1:0] hdr_tag = tq_dbf_hdr_data[HTAG_LSB+:TAG_W];
  wire                 hdr_rl = tq_dbf_hdr_data[HRL_BIT];
  wire                 rec_aw_fire = recw_aw_valid && recw_aw_ready;
  wire                 rec_w_fire = recw_w_valid && recw_w_ready;
  wire                 sv_aw_fire = dbsv_aw_valid && dbsv_aw_ready;
  wire                 sv_w_fire = dbsv_w_valid && dbsv_w_ready;
  wire                 ar_fire = dbsv_ar_valid && dbsv_ar_ready;
  wire                 r_fire = dbsv_r_valid && dbsv_r_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wh_q       <= 1'b0;
      rh_q       <= 1'b0;
      own_q      <= '0;
      rec_open_q <= 1'b0;
      sv_open_q  <= 1'b0;
      rec_len_q  <= '0;
      sv_len_q   <= '0;
      rec_beat_q <= '0;
      sv_beat_q  <= '0;
      rec_out_q  <= '0;
      sv_out_q   <= '0;
      rd_out_q   <= '0;
      armed_q    <= '0;
    end else begin
      if (hdr_fire) wh_q <= !wh_q;
      if (tq_dbf_rel) rh_q <= !rh_q;
      for (int h = 0; h < 2; h++) begin
        if (hdr_fire && (wh_q == h[0])) own_q[h] <= 1'b1;
        else if (tq_dbf_rel && (rh_q == h[0])) own_q[h] <= 1'b0;
      end
      if (rec_aw_fire) begin
        rec_open_q <= 1'b1;
        rec_len_q  <= recw_aw_data[LEN_LSB+:LEN_W];
        rec_beat_q <= '0;
      end else if (rec_w_fire) begin
        rec_beat_q <= rec_beat_q + 1'b1;
        if (recw_w_last) rec_open_q <= 1'b0;
      end
      if (sv_aw_fire) begin
        sv_open_q <= 1'b1;
        sv_len_q  <= dbsv_aw_data[LEN_LSB+:LEN_W];
        sv_beat_q <= '0;
      end else if (sv_w_fire) begin
        sv_beat_q <= sv_beat_q + 1'b1;
        if (dbsv_w_last) sv_open_q <= 1'b0;
      end
      rec_out_q <= rec_out_q + CNT_W'(rec_aw_fire) - CNT_W'(recw_b_valid);
      sv_out_q  <= sv_out_q + CNT_W'(sv_aw_fire) - CNT_W'(dbsv_b_valid);
      rd_out_q  <= rd_out_q + RD_CNT_W'(ar_fire) - RD_CNT_W'(r_fire && dbsv_r_last);
      for (int t = 0; t < TAG_N; t++) begin
        if (hdr_fire && hdr_rl && (hdr_tag == t[TAG_W-1:0])) armed_q[t] <= 1'b1;
        else if (done_valid && (done_tag == t[TAG_W-1:0])) armed_q[t] <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  // The checker samples the design's asynchronous reset as the disable condition of its
  // properties, a synchronous use that Verilator reports on the shared net.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  a_known :
  assert property (!$isunknown(
    {
      tq_dbf_hdr_ready,
      tq_dbf_rel,
      dbf_ib_rd,
      dbf_state,
      filt_start,
      wd_push,
      jb_push,
      recw_aw_valid,
      recw_w_valid,
      dbsv_ar_valid,
      dbsv_r_ready,
      dbsv_aw_valid,
      dbsv_w_valid,
      done_valid
    }
  ));
  a_state_range :
  assert property (dbf_state <= 4'd10);

  // Input handoff: header held until taken; dbf reads and releases only halves it owns, in
  // the order it received them
  a_hdr_hold :
  assert property (tq_dbf_hdr_valid && !tq_dbf_hdr_ready |=> tq_dbf_hdr_valid && $stable(
    tq_dbf_hdr_data
  ));
  a_rd_owned :
  assert property (dbf_ib_rd |-> own_q[dbf_ib_rd_half] && (dbf_ib_rd_half == rh_q));
  a_rel_owned :
  assert property (tq_dbf_rel |-> own_q[rh_q]);
  a_rel_pulse :
  assert property (tq_dbf_rel |=> !tq_dbf_rel);

  // Request streams: valid and data held until the transfer
  a_recw_aw_hold :
  assert property (recw_aw_valid && !recw_aw_ready |=> recw_aw_valid && $stable(recw_aw_data));
  a_recw_w_hold :
  assert property (recw_w_valid && !recw_w_ready |=> recw_w_valid && $stable(
    {recw_w_data, recw_w_strb, recw_w_last}
  ));
  a_dbsv_aw_hold :
  assert property (dbsv_aw_valid && !dbsv_aw_ready |=> dbsv_aw_valid && $stable(dbsv_aw_data));
  a_dbsv_w_hold :
  assert property (dbsv_w_valid && !dbsv_w_ready |=> dbsv_w_valid && $stable(
    {dbsv_w_data, dbsv_w_strb, dbsv_w_last}
  ));
  a_dbsv_ar_hold :
  assert property (dbsv_ar_valid && !dbsv_ar_ready |=> dbsv_ar_valid && $stable(dbsv_ar_data));

  // Write bursts: one burst at a time per client, beats only after the request, exactly
  // LEN + 1 beats with w_last on the last, full strobes
  a_recw_aw_one :
  assert property (recw_aw_valid |-> !rec_open_q);
  a_recw_w_after_aw :
  assert property (recw_w_valid |-> rec_open_q);
  a_recw_w_last :
  assert property (rec_w_fire |-> (recw_w_last == (rec_beat_q == rec_len_q)));
  a_recw_strb :
  assert property (recw_w_valid |-> (&recw_w_strb));
  a_dbsv_aw_one :
  assert property (dbsv_aw_valid |-> !sv_open_q);
  a_dbsv_w_after_aw :
  assert property (dbsv_w_valid |-> sv_open_q);
  a_dbsv_w_last :
  assert property (sv_w_fire |-> (dbsv_w_last == (sv_beat_q == sv_len_q)));
  a_dbsv_strb :
  assert property (dbsv_w_valid |-> (&dbsv_w_strb));
  // the engine serves one client at a time
  a_one_client :
  assert property (!((recw_aw_valid || recw_w_valid) && (dbsv_aw_valid || dbsv_w_valid)));

  // Responses only for outstanding writes (the number outstanding is the memory port's: an
  // aborted frame's bursts complete locally behind the AXI bursts before them)
  a_recw_b_out :
  assert property (recw_b_valid |-> (rec_out_q != '0));
  a_dbsv_b_out :
  assert property (dbsv_b_valid |-> (sv_out_q != '0));
  // A write request only while its client's tag FIFO has room: the memory port does not bound
  // a client's writes without a response by the FIFO's depth
  a_tag_room :
  assert property ((!recw_aw_valid || recw_tag_room) && (!dbsv_aw_valid || dbsv_tag_room));

  // Restore reads: read beats only for requested reads, accepted only during a restore;
  // requests only during a restore
  a_r_requested :
  assert property (dbsv_r_valid |-> (rd_out_q != '0));
  a_r_ready_restore :
  assert property (dbsv_r_ready |-> dbf_restore);
  a_ar_restore :
  assert property (dbsv_ar_valid |-> dbf_restore);
  // the first restore request only after every save write has its response
  a_ar_after_save :
  assert property ($rose(dbsv_ar_valid) |-> (sv_out_q == '0) && !sv_open_q);

  // Internal queues: pushes only with room (the passes check room before they start)
  a_wd_room :
  assert property (wd_push |-> wd_room);
  a_jb_room :
  assert property (jb_push |-> jb_room);
  a_filt_start :
  assert property (filt_start |-> !filt_busy);

  // Run done: only for a tag whose run end was taken
  a_done_armed :
  assert property (done_valid |-> armed_q[done_tag]);

  // Boundary strength. Picture of list 0 is 0; of list 1 is 0 when the frame's two lists are
  // one picture, else 1. A block's prediction uses the set of pictures of its used lists with
  // one MV per used list. bS 1 when the sets or the MV counts differ; with one MV each when
  // the MVs are 4 or more apart; with two MVs of two pictures when the MVs of the same
  // picture are; with two MVs of one picture when both pairings have such a pair.
  function automatic bit mv_far(logic [27:0] a, logic [27:0] b);
    int ax = 32'($signed(a[13:0]));
    int ay = 32'($signed(a[27:14]));
    int bx = 32'($signed(b[13:0]));
    int by = 32'($signed(b[27:14]));
    return (ax - bx >= 4) || (bx - ax >= 4) || (ay - by >= 4) || (by - ay >= 4);
  endfunction

  function automatic logic [2:0] bs_ref(bit en, bit mbe, bit same, bit ip, bit np, logic [57:0] mp,
                                        bit iq, bit nq, logic [57:0] mq);
    int          pic1 = same ? 0 : 1;
    int          cp = int'(mp[0]) + int'(mp[1]);
    int          cq = int'(mq[0]) + int'(mq[1]);
    logic [27:0] vp                             [2];
    logic [27:0] vq                             [2];
    int          pp                             [2];
    int          pq                             [2];
    int          n;
    bit          straight;
    bit          crossed;
    if (!en) return 3'd0;
    if (ip || iq) return mbe ? 3'd4 : 3'd3;
    if (np || nq) return 3'd2;
    if (cp != cq) return 3'd1;
    // the used lists' pictures and MVs, in list order
    n = 0;
    for (int l = 0; l < 2; l++) begin
      if (mp[l]) begin
        pp[n] = l == 0 ? 0 : pic1;
        vp[n] = mp[28*l+2+:28];
        n++;
      end
    end
    n = 0;
    for (int l = 0; l < 2; l++) begin
      if (mq[l]) begin
        pq[n] = l == 0 ? 0 : pic1;
        vq[n] = mq[28*l+2+:28];
        n++;
      end
    end
    if (cp == 1) return 3'((pp[0] != pq[0]) || mv_far(vp[0], vq[0]));
    if (!((pp[0] == pq[0] && pp[1] == pq[1]) || (pp[0] == pq[1] && pp[1] == pq[0]))) return 3'd1;
    if (pp[0] != pp[1]) begin
      if (pp[0] == pq[0]) return 3'(mv_far(vp[0], vq[0]) || mv_far(vp[1], vq[1]));
      return 3'(mv_far(vp[0], vq[1]) || mv_far(vp[1], vq[0]));
    end
    straight = mv_far(vp[0], vq[0]) || mv_far(vp[1], vq[1]);
    crossed  = mv_far(vp[0], vq[1]) || mv_far(vp[1], vq[0]);
    return 3'(straight && crossed);
  endfunction

  a_bs_rule :
  assert property (bs_step |-> bs_val == bs_ref(
    bs_en, bs_mb_edge, bs_sameref, bs_intra_p, bs_nz_p, bs_mot_p, bs_intra_q, bs_nz_q, bs_mot_q
  ));

endmodule
